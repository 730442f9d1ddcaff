// Link receiver reference model

package tct_link_model_pkg;

  import tct_pkg::*;

  // Storage bounds that the link latency rules promise
  localparam int PORT_TO_STORE = 12;
  localparam int READ_TO_STORE = 8;
  localparam int SYNC_SETTLE = 4;
  localparam int QUIET_CYCLES = 12;

  // Calibrated energy, rounded to nearest with ties to even, then clamped
  function automatic int calibrate(input int raw, input int pedestal, input int gain,
                                   input int nsamples);
    longint difference;
    longint product;
    longint quotient;
    longint remainder;
    difference = 16 * longint'(raw) - longint'(pedestal) * longint'(nsamples);
    product = difference * longint'(gain);
    quotient = product / 65536;
    remainder = product - quotient * 65536;
    if (remainder < 0) begin
      quotient -= 1;
      remainder += 65536;
    end
    if (remainder > 32768 || (remainder == 32768 && (quotient % 2) != 0)) quotient += 1;
    if (quotient < 1) return 1;
    if (quotient > 8191) return 8191;
    return int'(quotient);
  endfunction

  function automatic logic [31:0] make_record(input longint frame, input int kind, input bit last,
                                              input int channel, input int value);
    logic [31:0] word;
    word[31:24] = frame[7:0];
    word[23:21] = kind[2:0];
    word[20] = last;
    word[19:16] = channel[3:0];
    word[15:0] = value[15:0];
    return word;
  endfunction

  class maybe_hit;
    bit tile;
    int index;
    int energy;
    bit last;
  endclass

  class frame_result;
    longint frame;
    longint release_cycle;
    int energy[NUM_XTALS];
    int tile[NUM_TILES];
    int aux[NUM_AUX];
    bit aux_seen[NUM_LINKS][NUM_AUX];
    bit hit_seen[NUM_LINKS][CH_PER_LINK];
    bit seen[NUM_LINKS];
    bit closed[NUM_LINKS];
    bit overflow_mark[NUM_LINKS];
    maybe_hit maybe[NUM_LINKS][$];

    function new(input longint frame);
      this.frame = frame;
      foreach (energy[i]) energy[i] = 0;
      foreach (tile[i]) tile[i] = 0;
      foreach (aux[i]) aux[i] = 0;
      for (int l = 0; l < NUM_LINKS; l++) begin
        seen[l] = 1'b0;
        closed[l] = 1'b0;
        overflow_mark[l] = 1'b0;
        for (int a = 0; a < NUM_AUX; a++) aux_seen[l][a] = 1'b0;
        for (int c = 0; c < CH_PER_LINK; c++) hit_seen[l][c] = 1'b0;
      end
    endfunction
  endclass

  class buffered;
    longint frame;
    logic [31:0] word;
    longint arrival;
  endclass

  class link_model;
    // Time base
    bit synced;
    longint sync_cycle;
    longint sync_frame;
    int align_delay;
    longint rel_next;
    longint released_count;
    longint align_error_count;
    longint mismatch_count;

    // Configuration and commit
    bit switch_pending;
    longint commit_frame;
    int next_align_delay;
    int nsamples;
    int next_nsamples;
    logic [31:0] shadow[NUM_CAL_ENTRIES];
    bit written[NUM_CAL_ENTRIES];
    logic [31:0] active[NUM_CAL_ENTRIES];
    logic [31:0] next_table[NUM_CAL_ENTRIES];

    // Links
    bit locked[NUM_LINKS];
    longint cur[NUM_LINKS];
    bit cur_closed[NUM_LINKS];
    buffered queue[NUM_LINKS][$];
    bit overflow_open[NUM_LINKS];
    longint overflow_low[NUM_LINKS];
    longint overflow_high[NUM_LINKS];
    longint count[NUM_LINKS][NUM_LINK_COUNTERS];
    frame_result staging[longint];
    frame_result released[$];
    bit relaxed[longint];

    // Stimulus that the model cannot predict
    int stimulus_errors;
    string stimulus_note;
    longint last_event_cycle;
    longint quiet_from;
    longint quiet_until;

    function new();
      foreach (shadow[e]) begin
        shadow[e]  = '0;
        written[e] = 1'b0;
      end
      stimulus_errors = 0;
      reset(0);
    endfunction

    // Reset keeps the table data and clears the enable bits
    function void reset(input longint cycle);
      synced = 1'b0;
      align_delay = 48;
      nsamples = 1;
      rel_next = 0;
      released_count = 0;
      align_error_count = 0;
      mismatch_count = 0;
      switch_pending = 1'b0;
      foreach (shadow[e]) begin
        shadow[e][31] = 1'b0;
        active[e] = '0;
      end
      for (int l = 0; l < NUM_LINKS; l++) begin
        locked[l] = 1'b0;
        queue[l].delete();
        overflow_open[l] = 1'b0;
        for (int k = 0; k < NUM_LINK_COUNTERS; k++) count[l][k] = 0;
      end
      staging.delete();
      released.delete();
      last_event_cycle = cycle;
      quiet_from = -1;
      quiet_until = -1;
    endfunction

    function void stimulus_error(input string note);
      stimulus_errors++;
      if (stimulus_errors <= 10) $display("STIMULUS %s", note);
      stimulus_note = note;
    endfunction

    // Count one event, and flag it when it falls in a window kept quiet for a snapshot
    function void bump(input int link, input link_counter_e counter, input longint cycle);
      count[link][counter] += 1;
      last_event_cycle = cycle;
      if (cycle >= quiet_from && cycle <= quiet_until) begin
        stimulus_error($sformatf(
                       "link %0d counter %0d counts in cycle %0d, inside a snapshot window",
                       link,
                       counter,
                       cycle
                       ));
      end
    endfunction

    function longint counter_at(input longint cycle);
      return sync_frame + (cycle - sync_cycle) / 2;
    endfunction

    function bit phase_at(input longint cycle);
      return ((cycle - sync_cycle) % 2) != 0;
    endfunction

    // A pending ALIGN_DELAY applies to frames after C
    function longint release_cycle(input longint frame);
      int delay;
      delay = (switch_pending && frame > commit_frame) ? next_align_delay : align_delay;
      return sync_cycle + 2 * (frame + delay - sync_frame);
    endfunction

    // Extend a 16-bit frame number to the one nearest R
    function longint extend(input logic [15:0] value);
      logic [15:0] step;
      step = value - rel_next[15:0];
      return rel_next + longint'($signed(step));
    endfunction

    function void table_write(input int entry, input logic [31:0] word);
      shadow[entry]  = word;
      written[entry] = 1'b1;
    endfunction

    function void request_commit(input longint frame, input int new_align_delay,
                                 input int new_nsamples);
      switch_pending = 1'b1;
      commit_frame = frame;
      next_align_delay = new_align_delay;
      next_nsamples = new_nsamples;
      foreach (shadow[e]) next_table[e] = shadow[e];
    endfunction

    function void sync_pulse(input longint cycle, input logic [15:0] frame);
      if (!synced) begin
        synced = 1'b1;
        sync_cycle = cycle;
        sync_frame = frame;
        rel_next = frame;
      end else if (phase_at(cycle) || counter_at(cycle) % 65536 != frame) begin
        mismatch_count++;
      end
    endfunction

    // Release step, returns 1 when a frame is released in this cycle
    function bit step_release(input longint cycle, output longint frame);
      frame = 0;
      if (!synced || cycle <= sync_cycle || phase_at(cycle)) return 1'b0;
      frame = counter_at(cycle) - align_delay;
      if (frame < rel_next) return 1'b0;
      for (longint skipped = rel_next; skipped < frame; skipped++) staging.delete(skipped);
      finalize(frame, cycle);
      rel_next = frame + 1;
      if (switch_pending && frame >= commit_frame) begin
        align_delay = next_align_delay;
        nsamples = next_nsamples;
        foreach (active[e]) active[e] = next_table[e];
        switch_pending = 1'b0;
      end
      return 1'b1;
    endfunction

    function frame_result stage(input longint frame);
      if (!staging.exists(frame)) staging[frame] = new(frame);
      return staging[frame];
    endfunction

    function void finalize(input longint frame, input longint cycle);
      frame_result result;
      result = stage(frame);
      staging.delete(frame);
      result.release_cycle = cycle;
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (overflow_open[l] && frame >= overflow_low[l] && frame <= overflow_high[l]) begin
          result.overflow_mark[l] = 1'b1;
        end
        if (overflow_open[l] && frame >= overflow_high[l]) overflow_open[l] = 1'b0;
      end
      released.push_back(result);
      released_count++;
    endfunction

    // Close the accounts of a released frame once the stored uncertain hits are known
    function void account(input frame_result result, input int stored[NUM_LINKS],
                          input longint cycle, output bit link_err[NUM_LINKS]);
      bit any_err;
      any_err = 1'b0;
      for (int l = 0; l < NUM_LINKS; l++) begin
        bit seen;
        bit closed;
        seen   = result.seen[l] || stored[l] > 0;
        closed = result.closed[l];
        for (int i = 0; i < stored[l]; i++) begin
          if (result.maybe[l][i].last) closed = 1'b1;
        end
        for (int i = stored[l]; i < result.maybe[l].size(); i++) bump(l, LCNT_LATE, cycle);
        link_err[l] = result.overflow_mark[l];
        if (!seen) begin
          bump(l, LCNT_MISSING, cycle);
          link_err[l] = 1'b1;
        end else if (!closed) begin
          bump(l, LCNT_INCOMPLETE, cycle);
          link_err[l] = 1'b1;
        end
        if (link_err[l]) any_err = 1'b1;
      end
      if (any_err) begin
        align_error_count++;
        last_event_cycle = cycle;
      end
    endfunction

    // Reader, one record per link and cycle for frames in the staging window
    function void step_read(input longint cycle);
      for (int l = 0; l < NUM_LINKS; l++) begin
        buffered head;
        if (queue[l].size() == 0) continue;
        head = queue[l][0];
        if (head.frame >= rel_next + STAGE_FRAMES || head.arrival >= cycle) continue;
        void'(queue[l].pop_front());
        read_record(l, head, cycle);
      end
    endfunction

    function void read_record(input int link, input buffered head, input longint cycle);
      frame_result result;
      longint bound;
      int kind;
      int channel;
      bit last;
      bit protocol;
      kind = head.word[23:21];
      channel = head.word[19:16];
      last = head.word[20];

      if (head.frame < rel_next) begin
        bump(link, LCNT_LATE, cycle);
        return;
      end
      protocol = content_error(link, head.word);

      // Decide whether the record is stored before its release for certain
      bound = head.arrival + PORT_TO_STORE;
      if (cycle + READ_TO_STORE > bound) bound = cycle + READ_TO_STORE;
      result = stage(head.frame);
      if (bound >= release_cycle(head.frame)) begin
        if (relaxed.exists(
                head.frame * 64 + link
            ) && !protocol && kind == KIND_HIT && entry_of(
                link, channel, head.frame
            ) [31] && !result.hit_seen[link][channel]) begin
          maybe_hit hit;
          hit = new();
          hit.tile = link >= NUM_XLINKS;
          hit.index = hit.tile ? (link - NUM_XLINKS) * CH_PER_LINK + channel :
              link * CH_PER_LINK + channel;
          hit.energy = energy_of(link, head);
          hit.last = last;
          result.hit_seen[link][channel] = 1'b1;
          result.maybe[link].push_back(hit);
        end else begin
          stimulus_error($sformatf(
                         "link %0d record %08h for frame %0d read in cycle %0d, too close to its release in cycle %0d",
                         link,
                         head.word,
                         head.frame,
                         cycle,
                         release_cycle(
                             head.frame
                         )
                         ));
        end
        return;
      end

      // Mark the frame, also for records dropped here, since they still reach the staging write
      result.seen[link] = 1'b1;
      if (last) result.closed[link] = 1'b1;
      if (protocol) begin
        bump(link, LCNT_PROTOCOL, cycle);
        return;
      end

      case (kind)
        KIND_HIT: begin
          if (!entry_of(link, channel, head.frame) [31]) begin
            bump(link, LCNT_PROTOCOL, cycle);
          end else if (result.hit_seen[link][channel]) begin
            bump(link, LCNT_DUPLICATE, cycle);
          end else begin
            result.hit_seen[link][channel] = 1'b1;
            if (link < NUM_XLINKS) begin
              result.energy[link*CH_PER_LINK+channel] = energy_of(link, head);
            end else begin
              result.tile[(link-NUM_XLINKS)*CH_PER_LINK+channel] = energy_of(link, head);
            end
          end
        end
        KIND_AUX: begin
          if (result.aux_seen[link][channel]) begin
            bump(link, LCNT_DUPLICATE, cycle);
          end else begin
            result.aux_seen[link][channel] = 1'b1;
            if (int'(head.word[15:0]) > result.aux[channel]) result.aux[channel] = head.word[15:0];
          end
        end
        default: ;
      endcase
    endfunction

    // Flag record contents that the reader refuses
    function bit content_error(input int link, input logic [31:0] word);
      int kind;
      kind = word[23:21];
      if (kind > KIND_SYNC) return 1'b1;
      if (kind == KIND_AUX && (link < NUM_XLINKS || word[19:16] >= NUM_AUX)) return 1'b1;
      return kind == KIND_EMPTY && !word[20];
    endfunction

    // Table and sample count that apply to a frame
    function logic [31:0] entry_of(input int link, input int channel, input longint frame);
      if (switch_pending && frame >= commit_frame) return next_table[link*CH_PER_LINK+channel];
      return active[link*CH_PER_LINK+channel];
    endfunction

    function int energy_of(input int link, input buffered head);
      logic [31:0] entry;
      int samples;
      entry   = entry_of(link, head.word[19:16], head.frame);
      samples = (switch_pending && head.frame >= commit_frame) ? next_nsamples : nsamples;
      return calibrate(head.word[15:0], entry[15:0], entry[30:16], samples);
    endfunction

    // Classification of a record at the link port
    function void arrive(input int link, input logic [31:0] word, input longint cycle);
      int kind;
      bit last;
      logic [7:0] step8;
      longint step;
      longint frame;
      buffered entry;
      kind = word[23:21];
      last = word[20];

      if (synced && cycle >= sync_cycle && cycle < sync_cycle + SYNC_SETTLE) begin
        stimulus_error($sformatf("link %0d record in cycle %0d, next to the frame sync", link, cycle
                       ));
        return;
      end
      if (!synced) begin
        bump(link, LCNT_UNLOCKED, cycle);
        return;
      end

      // Sync records lock and relock
      if (kind == KIND_SYNC) begin
        frame = extend(word[15:0]);
        if (!locked[link]) begin
          locked[link] = 1'b1;
        end else if (frame != cur[link] + 1) begin
          bump(link, LCNT_PROTOCOL, cycle);
        end
        cur[link] = frame - 1;
        cur_closed[link] = 1'b1;
        return;
      end
      if (!locked[link]) begin
        bump(link, LCNT_UNLOCKED, cycle);
        return;
      end

      // Extend the frame number from the link sequence
      step8 = word[31:24] - cur[link][7:0];
      step  = longint'($signed(step8));
      frame = cur[link] + step;

      // Check arrival in order, the first check that applies decides
      if (rel_next - frame > LINK_LOST_LIMIT) begin
        locked[link] = 1'b0;
        bump(link, LCNT_LATE, cycle);
        return;
      end
      if (step < 0 || (step == 0 && cur_closed[link])) begin
        bump(link, LCNT_DUPLICATE, cycle);
        return;
      end
      if (frame - rel_next >= LINK_EARLY_LIMIT) begin
        bump(link, LCNT_PROTOCOL, cycle);
        return;
      end
      if (step > 0) begin
        cur[link] = frame;
        cur_closed[link] = 1'b0;
      end
      if (last) cur_closed[link] = 1'b1;
      if (frame < rel_next) begin
        bump(link, LCNT_LATE, cycle);
        return;
      end

      if (queue[link].size() >= LINK_BUF_DEPTH) begin
        bump(link, LCNT_OVERFLOW, cycle);
        if (!overflow_open[link]) begin
          overflow_open[link] = 1'b1;
          overflow_low[link]  = frame;
          overflow_high[link] = frame;
        end else if (frame > overflow_high[link]) begin
          overflow_high[link] = frame;
        end
        return;
      end
      entry = new();
      entry.frame = frame;
      entry.word = word;
      entry.arrival = cycle;
      queue[link].push_back(entry);
    endfunction
  endclass

endpackage

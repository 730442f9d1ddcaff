// Link receiver reference model

package tct_link_model_pkg;

  import tct_pkg::*;

  // Cycles from the port to the check and to the buffer write
  localparam int CHECK_DELAY = 2;
  localparam int WRITE_DELAY = 10;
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

  // Per link and frame state of the checker
  class frame_state;
    bit in_time;
    bit closed;
    bit marked;
    int energy[CH_PER_LINK];
    int aux[NUM_AUX];

    function new();
      in_time = 1'b0;
      closed  = 1'b0;
      marked  = 1'b0;
      foreach (energy[c]) energy[c] = 0;
      foreach (aux[a]) aux[a] = 0;
    endfunction
  endclass

  class frame_result;
    longint frame;
    longint release_cycle;
    int energy[NUM_XTALS];
    int tile[NUM_TILES];
    int aux[NUM_AUX];
    bit link_err[NUM_LINKS];

    function new(input longint frame);
      this.frame = frame;
      foreach (energy[i]) energy[i] = 0;
      foreach (tile[i]) tile[i] = 0;
      foreach (aux[i]) aux[i] = 0;
      foreach (link_err[l]) link_err[l] = 1'b0;
    endfunction
  endclass

  class arrival;
    int link;
    logic [31:0] word;
    longint cycle;
  endclass

  class stored_entry;
    longint arrival;
    longint frame;
    longint freed;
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
    int old_nsamples;
    longint switch_cycle;
    logic [31:0] shadow[NUM_CAL_ENTRIES];
    bit written[NUM_CAL_ENTRIES];
    logic [31:0] active[NUM_CAL_ENTRIES];
    logic [31:0] next_table[NUM_CAL_ENTRIES];
    logic [31:0] old_table[NUM_CAL_ENTRIES];
    bit table_new[NUM_LINKS];

    // Realignment at the end of the cycle after the release of C
    bit flush_due;
    longint flush_cycle;
    longint flush_frame;
    longint flush_release;

    // Links
    bit locked[NUM_LINKS];
    longint cur[NUM_LINKS];
    bit cur_closed[NUM_LINKS];
    bit has_stored[NUM_LINKS];
    longint last_stored[NUM_LINKS];
    bit channel_known[NUM_LINKS];
    longint channel_frame[NUM_LINKS];
    bit [CH_PER_LINK-1:0] channel_seen[NUM_LINKS];
    bit [NUM_AUX-1:0] line_seen[NUM_LINKS];
    bit restart[NUM_LINKS];
    bit revisited[NUM_LINKS];
    arrival pending[$];
    stored_entry stored[NUM_LINKS][$];
    frame_state states[NUM_LINKS][longint];
    longint count[NUM_LINKS][NUM_LINK_COUNTERS];
    longint event_cycles[NUM_LINKS][NUM_LINK_COUNTERS][$];
    longint clear_cycle;
    frame_result released[$];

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
      switch_cycle = -1;
      flush_due = 1'b0;
      foreach (shadow[e]) begin
        shadow[e][31] = 1'b0;
        active[e] = '0;
        old_table[e] = '0;
      end
      pending.delete();
      for (int l = 0; l < NUM_LINKS; l++) begin
        locked[l] = 1'b0;
        table_new[l] = 1'b0;
        has_stored[l] = 1'b0;
        channel_known[l] = 1'b0;
        restart[l] = 1'b0;
        revisited[l] = 1'b0;
        stored[l].delete();
        states[l].delete();
        for (int k = 0; k < NUM_LINK_COUNTERS; k++) begin
          count[l][k] = 0;
          event_cycles[l][k].delete();
        end
      end
      clear_cycle = cycle;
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
      event_cycles[link][counter].push_back(cycle);
      if (cycle > last_event_cycle) last_event_cycle = cycle;
      if (cycle >= quiet_from && cycle <= quiet_until) begin
        stimulus_error($sformatf(
                       "link %0d counter %0d counts in cycle %0d, inside a snapshot window",
                       link,
                       counter,
                       cycle
                       ));
      end
    endfunction

    // Link counter as copied by a snapshot, once every record checked before it is processed
    function longint count_between(input int link, input int counter, input longint from,
                                   input longint upto);
      longint total;
      total = 0;
      foreach (event_cycles[link][counter][i]) begin
        if (event_cycles[link][counter][i] >= from && event_cycles[link][counter][i] < upto)
          total++;
      end
      return total;
    endfunction

    function longint counter_at(input longint cycle);
      return sync_frame + (cycle - sync_cycle) / 2;
    endfunction

    function bit phase_at(input longint cycle);
      return ((cycle - sync_cycle) % 2) != 0;
    endfunction

    // Extend a 16-bit frame number to the one nearest the counter
    function longint extend(input logic [15:0] value, input longint cycle);
      logic [15:0] step;
      longint counter;
      counter = counter_at(cycle);
      step = value - counter[15:0];
      return counter + longint'($signed(step));
    endfunction

    function frame_state state(input int link, input longint frame);
      if (!states[link].exists(frame)) states[link][frame] = new();
      return states[link][frame];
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
      foreach (table_new[l]) table_new[l] = 1'b0;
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
      for (longint skipped = rel_next; skipped < frame; skipped++) begin
        for (int l = 0; l < NUM_LINKS; l++) states[l].delete(skipped);
      end
      finalize(frame, cycle);
      rel_next = frame + 1;
      if (switch_pending && frame >= commit_frame) begin
        if (next_align_delay != align_delay) begin
          flush_due = 1'b1;
          flush_cycle = cycle + 1;
          flush_frame = frame;
          flush_release = cycle;
        end
        align_delay = next_align_delay;
        old_nsamples = nsamples;
        nsamples = next_nsamples;
        foreach (active[e]) begin
          old_table[e] = active[e];
          active[e] = next_table[e];
        end
        switch_cycle   = cycle;
        switch_pending = 1'b0;
      end
      return 1'b1;
    endfunction

    // Read every link at the release and judge the frame
    function void finalize(input longint frame, input longint cycle);
      frame_result result;
      bit any_err;
      result = new(frame);
      result.release_cycle = cycle;
      any_err = 1'b0;
      for (int l = 0; l < NUM_LINKS; l++) begin
        frame_state s;
        s = state(l, frame);
        states[l].delete(frame);
        for (int i = 0; i < stored[l].size(); i++) begin
          if (stored[l][i].freed < 0 && stored[l][i].frame == frame) stored[l][i].freed = cycle;
          else if (stored[l][i].freed < 0 && stored[l][i].frame < frame) begin
            stimulus_error(
                $sformatf(
                "link %0d holds frame %0d at the release of %0d", l, stored[l][i].frame, frame));
          end
        end
        for (int c = 0; c < CH_PER_LINK; c++) begin
          if (s.energy[c] == 0) continue;
          if (l < NUM_XLINKS) result.energy[l*CH_PER_LINK+c] = s.energy[c];
          else result.tile[(l-NUM_XLINKS)*CH_PER_LINK+c] = s.energy[c];
        end
        for (int a = 0; a < NUM_AUX; a++) begin
          if (s.aux[a] > result.aux[a]) result.aux[a] = s.aux[a];
        end
        result.link_err[l] = 1'b1;
        if (s.marked) bump(l, LCNT_INCOMPLETE, cycle);
        else if (!s.in_time) bump(l, LCNT_MISSING, cycle);
        else if (!s.closed) bump(l, LCNT_INCOMPLETE, cycle);
        else result.link_err[l] = 1'b0;
        if (result.link_err[l]) any_err = 1'b1;
      end
      if (any_err) begin
        align_error_count++;
        if (cycle > last_event_cycle) last_event_cycle = cycle;
      end
      released.push_back(result);
      released_count++;
    endfunction

    // Records whose write falls in this cycle are checked now, with R_w known
    function void step_check(input longint cycle);
      while (pending.size() > 0 && pending[0].cycle + WRITE_DELAY <= cycle) begin
        arrival a;
        a = pending.pop_front();
        check_record(a.link, a.word, a.cycle);
      end
      if (flush_due && flush_cycle == cycle) begin
        flush_due = 1'b0;
        flush();
      end
    endfunction

    // Entries of frames after C leave the buffers, and frames after C that had records are marked
    function void flush();
      for (int l = 0; l < NUM_LINKS; l++) begin
        longint f;
        for (int i = 0; i < stored[l].size(); i++) begin
          if (stored[l][i].freed < 0 && stored[l][i].frame > flush_frame) begin
            stored[l][i].freed = flush_release;
            bump(l, LCNT_FLUSHED, flush_cycle);
          end
        end
        if (states[l].first(f)) begin
          do begin
            frame_state s;
            s = states[l][f];
            if (f > flush_frame && s.in_time) begin
              s.marked = 1'b1;
              for (int c = 0; c < CH_PER_LINK; c++) s.energy[c] = 0;
              for (int a = 0; a < NUM_AUX; a++) s.aux[a] = 0;
            end
          end while (states[l].next(
              f
          ));
        end
      end
    endfunction

    function int held(input int link, input longint at);
      int total;
      total = 0;
      while (stored[link].size() > 0 && stored[link][0].freed >= 0 &&
             stored[link][0].freed < at - 64) begin
        void'(stored[link].pop_front());
      end
      for (int i = 0; i < stored[link].size(); i++) begin
        if (stored[link][i].arrival < at &&
            (stored[link][i].freed < 0 || stored[link][i].freed > at)) begin
          total++;
        end
      end
      return total;
    endfunction

    // Table in use by the link at its check
    function logic [31:0] entry_at(input int link, input int channel, input longint frame,
                                   input longint check, output int samples);
      int e;
      e = link * CH_PER_LINK + channel;
      if (switch_pending) begin
        if (frame >= commit_frame) table_new[link] = 1'b1;
        samples = table_new[link] ? next_nsamples : nsamples;
        return table_new[link] ? next_table[e] : active[e];
      end
      if (switch_cycle >= 0 && switch_cycle > check && !table_new[link] && frame < commit_frame)
      begin
        samples = old_nsamples;
        return old_table[e];
      end
      samples = nsamples;
      return active[e];
    endfunction

    // Classification of a record at the link port
    function void arrive(input int link, input logic [31:0] word, input longint cycle);
      arrival a;
      if (synced && cycle >= sync_cycle && cycle < sync_cycle + SYNC_SETTLE) begin
        stimulus_error($sformatf("link %0d record in cycle %0d, next to the frame sync", link, cycle
                       ));
        return;
      end
      a = new();
      a.link = link;
      a.word = word;
      a.cycle = cycle;
      pending.push_back(a);
    endfunction

    // The checks of "Classification" in their order
    function void check_record(input int link, input logic [31:0] word, input longint at);
      int kind;
      int channel;
      bit last;
      logic [7:0] step8;
      longint step;
      longint frame;
      longint check;
      logic [31:0] entry;
      int samples;
      frame_state s;
      kind = word[23:21];
      channel = word[19:16];
      last = word[20];
      check = at + CHECK_DELAY;

      if (!synced || at < sync_cycle) begin
        bump(link, LCNT_UNLOCKED, check);
        return;
      end
      if (kind == KIND_SYNC) begin
        frame = extend(word[15:0], at);
        if (locked[link] && frame != cur[link] + 1) bump(link, LCNT_PROTOCOL, check);
        if (!locked[link] || frame != cur[link] + 1) restart[link] = 1'b1;
        locked[link] = 1'b1;
        cur[link] = frame - 1;
        cur_closed[link] = 1'b1;
        return;
      end
      if (!locked[link]) begin
        bump(link, LCNT_UNLOCKED, check);
        return;
      end

      // Extend the frame number from the link sequence
      step8 = word[31:24] - cur[link][7:0];
      step  = longint'($signed(step8));
      frame = cur[link] + step;
      if (step < 0 || (step == 0 && cur_closed[link])) begin
        bump(link, LCNT_DUPLICATE, check);
        return;
      end
      if (frame >= rel_next + LINK_FAR_LIMIT) begin
        bump(link, LCNT_PROTOCOL, check);
        return;
      end
      cur[link] = frame;
      cur_closed[link] = last;
      if (frame < rel_next - LINK_LOST_LIMIT) begin
        locked[link] = 1'b0;
        bump(link, LCNT_LATE, check);
        return;
      end
      if (frame < rel_next) begin
        bump(link, LCNT_LATE, check);
        return;
      end
      s = state(link, frame);
      if (frame > rel_next + LINK_EARLY_LIMIT) begin
        s.marked = 1'b1;
        bump(link, LCNT_PROTOCOL, check);
        return;
      end

      // Arrived in time. A visit of a frame opens at a change of frame or after a lock, and it
      // revisits its frame when the last frame stored is at or beyond it. The channel check counts
      // the entries stored in the visit only.
      entry = entry_at(link, channel, frame, check, samples);
      if (!channel_known[link] || frame != channel_frame[link] || restart[link]) begin
        channel_known[link] = 1'b1;
        channel_frame[link] = frame;
        channel_seen[link] = '0;
        line_seen[link] = '0;
        revisited[link] = has_stored[link] && last_stored[link] >= frame;
        restart[link] = 1'b0;
      end
      s.in_time = 1'b1;
      if (last) s.closed = 1'b1;
      if (kind > KIND_SYNC || (kind == KIND_AUX && (link < NUM_XLINKS || channel >= NUM_AUX)) ||
          (kind == KIND_EMPTY && !last) || (kind == KIND_HIT && !entry[31])) begin
        bump(link, LCNT_PROTOCOL, check);
        return;
      end
      if (kind == KIND_EMPTY) return;
      if ((kind == KIND_HIT && channel_seen[link][channel]) ||
          (kind == KIND_AUX && line_seen[link][channel])) begin
        bump(link, LCNT_DUPLICATE, check);
        return;
      end

      // Drop every hit and aux record of a revisited frame
      if (revisited[link]) begin
        s.marked = 1'b1;
        bump(link, LCNT_DUPLICATE, check);
        return;
      end
      if (held(link, at) >= LINK_BUF_DEPTH) begin
        s.marked = 1'b1;
        bump(link, LCNT_OVERFLOW, check);
        return;
      end
      begin
        stored_entry e;
        e = new();
        e.arrival = at;
        e.frame = frame;
        e.freed = -1;
        stored[link].push_back(e);
        has_stored[link]  = 1'b1;
        last_stored[link] = frame;
      end
      if (kind == KIND_HIT) begin
        channel_seen[link][channel] = 1'b1;
        s.energy[channel] = calibrate(word[15:0], entry[15:0], entry[30:16], samples);
      end else begin
        line_seen[link][channel] = 1'b1;
        s.aux[channel] = word[15:0];
      end
    endfunction
  endclass

endpackage

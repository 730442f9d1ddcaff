// Readout unit test

module tb_tct_readout;
  import tct_pkg::*;
  import tct_readout_ref_pkg::*;

  localparam int MAX_REPORTS = 30;
  localparam int RESET_CYCLES = 4;
  localparam int ALIGN = 48;
  localparam int LATENCY = 256;
  localparam int CLUSTER_DELAY = 9;
  localparam int SINGLE_DELAY = 12;
  localparam int MC_DELAY = 3;
  localparam int MAX_WINDOW = (1 << WINDOW_W) - 1;
  localparam int FRAME_WORDS_FULL = 6 * MAX_CLUSTERS + 2 * NUM_SINGLES + NUM_PAIRS + 2;

  // Pairs arrive in the cycle of the release of frame F + 29, the latest the readout takes
  localparam int PAIR_DELAY = 2 * (WORD_READY_FRAMES - 1 - EVAL_OFFSET);

  typedef struct {
    frame_t                  frame;
    logic                    top;
    logic [MAX_CLUSTERS-1:0] valid;
    record_t                 records[MAX_CLUSTERS];
    record_t                 positions[MAX_CLUSTERS];
    record_t                 polars[MAX_CLUSTERS];
  } cluster_in_t;

  typedef struct {
    frame_t               frame;
    logic [NUM_PAIRS-1:0] fire;
    record_t              records[NUM_PAIRS];
  } pair_in_t;

  typedef struct {
    frame_t      frame;
    logic        mult_fire;
    record_t     mult;
    calib_fire_t calib_fire;
    record_t     calib;
  } mc_in_t;

  typedef struct {
    frame_t                 frame;
    logic                   top;
    logic [NUM_SINGLES-1:0] fire;
    record_t                records[NUM_SINGLES];
  } single_in_t;

  // Accept modes: exact, gaps allowed with DATA_LOST, window gone from the index, and by the write
  // rule, which is exact when every window frame was written and otherwise expects the records of
  // the frames written with DATA_LOST
  typedef enum int {
    EXACT,
    LOSSY,
    EXPIRED,
    BY_RULE,
    GAPPED
  } accept_mode_e;

  typedef struct {
    frame_t       frame;
    accept_mode_e mode;
    logic         switching;
  } accept_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic phase = 1'b1;
  frame_t counter = '1;
  logic rel_valid = 1'b0;
  frame_t rel_frame = '0;
  logic synced = 1'b0;
  logic cluster_valid = 1'b0;
  frame_t cluster_frame = '0;
  logic cluster_top = 1'b0;
  logic [MAX_CLUSTERS-1:0] cluster_rec_valid = '0;
  record_t [MAX_CLUSTERS-1:0] cluster_rec = '0;
  record_t [MAX_CLUSTERS-1:0] position_rec = '0;
  record_t [MAX_CLUSTERS-1:0] polar_rec = '0;
  logic pair_valid = 1'b0;
  frame_t pair_frame = '0;
  logic [NUM_PAIRS-1:0] pair_fire = '0;
  record_t [NUM_PAIRS-1:0] pair_rec = '0;
  logic mc_valid = 1'b0;
  frame_t mc_frame = '0;
  logic mult_fire = 1'b0;
  record_t mult_rec = '0;
  calib_fire_t calib_fire = '0;
  record_t calib_rec = '0;
  logic single_valid = 1'b0;
  frame_t single_frame = '0;
  logic single_top = 1'b0;
  logic [NUM_SINGLES-1:0] single_fire = '0;
  record_t [NUM_SINGLES-1:0] single_rec = '0;
  logic l1a_valid = 1'b0;
  frame_t l1a_frame = '0;
  logic busy;
  logic axis_tvalid;
  logic [63:0] axis_tdata;
  logic axis_tlast;
  logic axis_tready = 1'b1;
  cfg_t cfg = '0;
  logic commit_pending = 1'b0;
  frame_t commit_frame = '0;
  logic mon_snapshot = 1'b0;
  logic mon_clear = 1'b0;
  logic mon_read = 1'b0;
  logic read_request = 1'b0;
  logic [APB_ADDR_W-1:0] mon_addr = '0;
  logic [APB_DATA_W-1:0] mon_rdata;
  logic drop_event;
  logic trunc_event;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int reset_count = 0;
  frame_t next_release = '0;
  logic sync_request = 1'b0;
  frame_t sync_value = '0;
  cluster_in_t cluster_queue[longint];
  single_in_t single_queue[longint];
  pair_in_t pair_queue[longint];
  mc_in_t mc_queue[longint];
  frame_data pending_frames[frame_t];
  frame_data written[frame_t];
  logic released[frame_t];
  longint release_cycle[frame_t];
  frame_t due_writes[longint];
  longint write_cycle[frame_t];
  accept_t accepts[$];
  logic accept_request = 1'b0;
  frame_t accept_frame = '0;
  accept_mode_e accept_mode = EXACT;
  logic accept_switching = 1'b0;
  logic snapshot_request = 1'b0;
  logic drop_since_event = 1'b0;
  int event_number = 0;
  int ready_percent = 100;
  int records_percent = 50;
  logic heavy = 1'b0;
  logic commit_request = 1'b0;
  longint pending_clear_cycle = -1;
  int before_frames = 2;
  int after_frames = 2;
  int word_limit = 4095;
  int latency = LATENCY;
  int align = ALIGN;
  int commit_align = ALIGN;
  int busy_align = ALIGN;
  logic realign_armed = 1'b0;
  int commit_releases = 0;

  // Settings of the commit in flight, applied at the write of its frame C
  int next_before = 2;
  int next_after = 2;
  int next_limit = 4095;
  int next_latency = LATENCY;
  int next_align = ALIGN;
  logic switch_armed = 1'b0;
  longint switch_cycle = -100;
  int old_before = 2;
  int old_after = 2;
  int old_limit = 4095;
  logic old_allowed = 1'b0;
  logic [APB_DATA_W-1:0] count_events = '0;
  logic [APB_DATA_W-1:0] count_drops = '0;
  logic [APB_DATA_W-1:0] count_trunc = '0;
  int drop_events = 0;
  int trunc_events = 0;
  int events_seen = 0;
  int lost_events = 0;
  record_t stream[$];
  logic stall_previous = 1'b0;
  logic measuring = 1'b0;
  logic in_body = 1'b0;
  int body_beats = 0;
  int body_gaps = 0;
  int start_gaps = 0;
  longint last_event_cycle = 0;
  longint first_word_cycle = 0;
  longint header_cycle = 0;
  longint header_cycles[frame_t];
  frame_t event_frame = '0;
  int event_records = 0;
  logic [64:0] stall_word = '0;

  // Busy reference, two cycles behind the pins: the unit takes each accept and sees each stream
  // handshake one cycle late, and the drop of each accept is known one cycle after that
  localparam int LATE_FRAMES = 512;
  localparam int BUSY_MARGIN_CYCLES = 16;
  longint drain_bound = 0;
  int outstanding = 0;
  logic window_busy = 1'b0;
  int window_busy_cycles = 0;
  logic timing_rewrite = 1'b0;
  int rewrite_margin = 0;
  int closest_rewrite = 0;
  logic previous_reset = 1'b1;
  logic previous_accept = 1'b0;
  logic previous_stall = 1'b0;
  logic previous_trailer = 1'b0;
  frame_t previous_take_frame = '0;
  frame_t previous_counter = '0;
  logic pin_reset = 1'b1;
  logic pin_accept = 1'b0;
  logic pin_stall = 1'b0;
  logic pin_trailer = 1'b0;
  frame_t pin_take_frame = '0;
  frame_t pin_counter = '0;
  logic previous_settling = 1'b0;
  logic switch_hold = 1'b0;

  always #1 clk = ~clk;

  tct_readout u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_phase            (phase),
      .i_frame            (counter),
      .i_rel_valid        (rel_valid),
      .i_rel_frame        (rel_frame),
      .i_synced           (synced),
      .i_cluster_valid    (cluster_valid),
      .i_cluster_frame    (cluster_frame),
      .i_cluster_top      (cluster_top),
      .i_cluster_rec_valid(cluster_rec_valid),
      .i_cluster_rec      (cluster_rec),
      .i_position_rec     (position_rec),
      .i_polar_rec        (polar_rec),
      .i_single_valid     (single_valid),
      .i_single_frame     (single_frame),
      .i_single_top       (single_top),
      .i_single_fire      (single_fire),
      .i_single_rec       (single_rec),
      .i_pair_valid       (pair_valid),
      .i_pair_frame       (pair_frame),
      .i_pair_fire        (pair_fire),
      .i_pair_rec         (pair_rec),
      .i_mc_valid         (mc_valid),
      .i_mc_frame         (mc_frame),
      .i_mult_fire        (mult_fire),
      .i_mult_rec         (mult_rec),
      .i_calib_fire       (calib_fire),
      .i_calib_rec        (calib_rec),
      .i_l1a_valid        (l1a_valid),
      .i_l1a_frame        (l1a_frame),
      .o_busy             (busy),
      .o_axis_tvalid      (axis_tvalid),
      .o_axis_tdata       (axis_tdata),
      .o_axis_tlast       (axis_tlast),
      .i_axis_tready      (axis_tready),
      .i_cfg              (cfg),
      .i_commit_pending   (commit_pending),
      .i_commit_frame     (commit_frame),
      .i_mon_snapshot     (mon_snapshot),
      .i_mon_clear        (mon_clear),
      .i_mon_read         (mon_read),
      .i_mon_addr         (mon_addr),
      .o_mon_rdata        (mon_rdata),
      .o_drop_event       (drop_event),
      .o_trunc_event      (trunc_event)
  );

  // Bounds of the busy window term at the tb's settings
  function automatic int event_bound();
    int frames;
    int words;
    frames = before_frames + after_frames + 1;
    words  = (FRAME_WORDS_FULL * frames < word_limit) ? FRAME_WORDS_FULL * frames : word_limit;
    return words + frames + MASK_WORDS + 18;
  endfunction

  // Largest time from the start of an event to the last record of a window frame at full load,
  // less the two cycles per frame by which that frame's rewrite follows the first frame's
  function automatic int frame_bound();
    int frames;
    int bound;
    frames = before_frames + after_frames + 1;
    bound  = 0;
    for (int k = 0; k < frames; k++) begin
      int words;
      words = (FRAME_WORDS_FULL * (k + 1) < word_limit) ? FRAME_WORDS_FULL * (k + 1) : word_limit;
      if (words + (k + 1) + 17 - 2 * k > bound) bound = words + (k + 1) + 17 - 2 * k;
    end
    return bound;
  endfunction

  function automatic int busy_deadline();
    return 2 * (INDEX_FRAMES + WORD_READY_FRAMES + busy_align - latency - LATE_FRAMES - before_frames) -
        BUSY_MARGIN_CYCLES;
  endfunction

  // Wait bound of an accept for frame F in counter frame X, with F - X taken modulo 2^16
  function automatic int busy_wait(frame_t frame, frame_t now);
    int cycles;
    int lead;
    lead   = int'($signed(frame_t'(frame - now)));
    cycles = 2 * (lead + after_frames + WORD_READY_FRAMES + busy_align) + BUSY_MARGIN_CYCLES;
    return (cycles > 0) ? cycles : 0;
  endfunction

  // Apply the previous cycle to the drain bound and work out this cycle's window term
  function automatic void busy_reference();
    int   wait_cycles;
    logic drained;
    if (previous_reset) begin
      drain_bound = 0;
      outstanding = 0;
      switch_hold = 1'b0;
    end else begin
      outstanding -= int'(previous_trailer);
      drained = outstanding == 0;
      if (drained) begin
        drain_bound = 0;
      end else if (!previous_stall && drain_bound > 0) begin
        drain_bound--;
      end
      if (previous_accept && !drop_event) begin
        outstanding++;
        wait_cycles = busy_wait(previous_take_frame, previous_counter);
        drain_bound = ((drain_bound > wait_cycles) ? drain_bound : wait_cycles) + event_bound();
      end
      switch_hold = previous_settling ||
          (switch_hold && !(drained && !(previous_accept && !drop_event)));
    end
    window_busy = !previous_reset &&
        (switch_hold || (outstanding > 0 && drain_bound + frame_bound() > busy_deadline()));
    window_busy_cycles += int'(window_busy);
    previous_reset = !rst_n;
    previous_accept = pin_accept && !pin_reset;
    previous_stall = pin_stall;
    previous_trailer = pin_trailer;
    previous_take_frame = pin_take_frame;
    previous_counter = pin_counter;
    pin_reset = !rst_n;
    pin_accept = l1a_valid;
    pin_stall = axis_tvalid && !axis_tready;
    pin_trailer = axis_tvalid && axis_tready && axis_tlast;
    pin_take_frame = l1a_frame;
    pin_counter = counter;
    previous_settling = cycle >= switch_cycle && cycle <= switch_cycle + 3;
  endfunction

  // Count one check
  function automatic void check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("FAIL cycle %0d (counter %0d): %s", cycle, counter, what);
      end
    end
  endfunction

  function automatic int edge_col();
    int cols[6] = '{0, 1, 2, COLS - 3, COLS - 2, COLS - 1};
    return ($urandom_range(1, 0) == 0) ? cols[$urandom_range(5, 0)] : $urandom_range(COLS - 1, 0);
  endfunction

  function automatic int edge_row(logic top);
    int low;
    low = top ? HALF_ROWS : 0;
    case ($urandom_range(
        3, 0
    ))
      0: return low;
      1: return low + HALF_ROWS - 1;
      2: return top ? low + 1 : low + HALF_ROWS - 2;
      default: return low + $urandom_range(HALF_ROWS - 1, 0);
    endcase
  endfunction

  // Records of frame X-4, delivered like compact and singles do
  function automatic void make_frame(frame_t frame);
    frame_data data;
    data = new();
    for (int half = 0; half < 2; half++) begin
      cluster_in_t clusters;
      int count;
      clusters.frame = frame;
      clusters.top = (half == 0);
      count = heavy ? MAX_CLUSTERS :
          (($urandom_range(99, 0) < records_percent) ? $urandom_range(MAX_CLUSTERS, 1) : 0);
      clusters.valid = MAX_CLUSTERS'((1 << count) - 1);
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        clusters.records[slot] = cluster_word(
            edge_col(),
            edge_row(
                clusters.top
            ),
            $urandom_range(
                8191, 0
            ),
            $urandom_range(
                9, 1
            ),
            frame,
            1'($urandom()),
            1'($urandom())
        );
        clusters.positions[slot] = {9'h0D8, 55'({$urandom(), $urandom()})};
        clusters.polars[slot] = {9'h0D9, 55'({$urandom(), $urandom()})};
        if (clusters.valid[slot]) begin
          data.words.push_back(clusters.records[slot]);
          data.words.push_back(clusters.positions[slot]);
          data.words.push_back(clusters.polars[slot]);
        end
      end
      cluster_queue[cycle+CLUSTER_DELAY+half] = clusters;
    end
    for (int half = 0; half < 2; half++) begin
      single_in_t singles;
      singles.frame = frame;
      singles.top   = (half == 0);
      for (int i = 0; i < NUM_SINGLES; i++) begin
        singles.fire[i] = heavy || ($urandom_range(99, 0) < records_percent / 2);
        singles.records[i] = {9'h0D3, 3'(i), singles.top, 19'($urandom()), 16'($urandom()), frame};
      end
      single_queue[cycle+SINGLE_DELAY+half] = singles;
    end

    // Ring order: each half with its position and polar records after every cluster, then each
    // singles instance top and bottom
    for (int i = 0; i < NUM_SINGLES; i++) begin
      for (int half = 0; half < 2; half++) begin
        single_in_t singles;
        singles = single_queue[cycle+SINGLE_DELAY+half];
        if (singles.fire[i]) data.words.push_back(singles.records[i]);
      end
    end

    // Pair instances, then multiplicity and calibration
    begin
      pair_in_t pairs;
      mc_in_t   mc;
      pairs.frame = frame;
      for (int i = 0; i < NUM_PAIRS; i++) begin
        pairs.fire[i] = heavy || ($urandom_range(99, 0) < records_percent / 2);
        pairs.records[i] = {9'h0D4, 3'(i), 36'({$urandom(), $urandom()}), frame};
        if (pairs.fire[i]) data.words.push_back(pairs.records[i]);
      end
      pair_queue[cycle+PAIR_DELAY] = pairs;
      mc.frame = frame;
      mc.mult_fire = heavy || ($urandom_range(99, 0) < records_percent / 2);
      mc.mult = {9'h0D6, 39'({$urandom(), $urandom()}), frame};
      mc.calib_fire = heavy ? 4'($urandom_range(15, 1)) :
          (($urandom_range(99, 0) < records_percent / 2) ? 4'($urandom_range(15, 1)) : 4'd0);
      mc.calib = {9'h0D5, 39'({$urandom(), $urandom()}), frame};
      if (mc.mult_fire) data.words.push_back(mc.mult);
      if (mc.calib_fire != '0) data.words.push_back(mc.calib);
      mc_queue[cycle+MC_DELAY] = mc;
    end
    pending_frames[frame] = data;
  endfunction

  // Frame order modulo 2^16
  function automatic logic at_or_after(frame_t frame, frame_t from);
    frame_t lag;
    lag = frame - from;
    return !lag[FRAME_W-1];
  endfunction

  // Write the records of a frame in this cycle, as the ring does nine cycles later. The first frame
  // written from frame C on switches the readout settings.
  function automatic void write_frame(frame_t frame);
    if (pending_frames.exists(frame)) begin
      written[frame] = pending_frames[frame];
      pending_frames.delete(frame);
    end else begin
      written[frame] = new();
    end
    write_cycle[frame] = cycle;
    if (written.exists(frame_t'(frame - 8000))) written.delete(frame_t'(frame - 8000));
    if (switch_armed && at_or_after(frame, commit_frame)) begin
      switch_cycle = cycle + 9;
      switch_armed = 1'b0;
    end
  endfunction

  function automatic void on_release(frame_t frame);
    frame_t final_frame;
    longint due_cycle;
    released[frame] = 1'b1;
    release_cycle[frame] = cycle;
    if (released.exists(frame_t'(frame - EVAL_OFFSET))) make_frame(frame_t'(frame - EVAL_OFFSET));

    // Write frame F by the rule, and never where F + 30 is passed over
    final_frame = frame_t'(frame - WORD_READY_FRAMES);
    if (released.exists(final_frame)) begin
      due_cycle = write_trigger(release_cycle[final_frame], cycle);
      if (due_cycle > cycle) due_writes[due_cycle] = final_frame;
      else write_frame(final_frame);
    end

    // Pending clears at the 32nd release after the first release of frame C or later
    if (commit_pending && at_or_after(frame, commit_frame)) begin
      commit_releases++;
      if (commit_releases == COMMIT_HOLD + 1) pending_clear_cycle = cycle + 1;
    end

    // A realigning commit changes the release delay after frame C
    if (realign_armed && frame == commit_frame) begin
      align = commit_align;
      realign_armed = 1'b0;
    end
  endfunction

  // Expected event of an accept at the given settings
  function automatic event_t expected_with(accept_t accept, int window_before, int window_after,
                                           int limit);
    event_t wanted;
    wanted.frame = accept.frame;
    wanted.mode = accept.mode;
    wanted.dropped = drop_since_event;
    wanted.before_frames = window_before;
    wanted.after_frames = window_after;
    wanted.truncated = 1'b0;
    wanted.records = {};
    for (int k = -window_before; k <= window_after; k++) begin
      frame_t frame;
      frame = frame_t'(accept.frame + k);
      if (!written.exists(frame)) continue;
      foreach (written[frame].words[i]) begin
        if (wanted.records.size() < limit) wanted.records.push_back(written[frame].words[i]);
        else wanted.truncated = 1'b1;
      end
    end
    return wanted;
  endfunction

  // Every frame of the window written
  function automatic logic window_written(frame_t frame);
    for (int k = -before_frames; k <= after_frames; k++) begin
      if (!written.exists(frame_t'(frame + k))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Expected event of the oldest accept. An accept taken before a switch may start under either
  // commit, and once one starts under the new commit every later one must too.
  function automatic event_t expected_event(record_t words[$]);
    event_t  wanted;
    event_t  older;
    accept_t accept;
    int      records;
    accept = accepts.pop_front();
    if (accept.mode == BY_RULE) accept.mode = window_written(accept.frame) ? EXACT : GAPPED;
    wanted = expected_with(accept, before_frames, after_frames, word_limit);
    if (accept.switching && old_allowed) begin
      older   = expected_with(accept, old_before, old_after, old_limit);
      records = words.size() - 2 - MASK_WORDS;
      if (words.size() > 0 && words[0][15:0] == {8'(old_before), 8'(old_after)} &&
          (records == older.records.size() || accept.mode != EXACT && records < older.records.size()
          && older.records.size() != wanted.records.size())) begin
        return older;
      end
    end
    old_allowed = 1'b0;
    return wanted;
  endfunction

  // Compare one whole event with the model
  function automatic void check_event(record_t words[$]);
    event_t wanted;
    record_t sent[$];
    record_t header;
    record_t trailer;
    link_masks_t masks;
    int position;
    logic lost;
    logic truncated;
    int mask_start;
    if (accepts.size() == 0) begin
      check(1'b0, $sformatf("event of %0d words without an accept", words.size()));
      return;
    end
    wanted = expected_event(words);
    header_cycle = first_word_cycle;
    header_cycles[wanted.frame] = first_word_cycle;
    event_frame = wanted.frame;
    event_records = words.size() - 2 - MASK_WORDS;
    events_seen++;
    last_event_cycle = cycle;
    count_events++;
    drop_since_event = 1'b0;
    if (words.size() < 2 + MASK_WORDS) begin
      check(1'b0, $sformatf("event of frame %0d has only %0d words", wanted.frame, words.size()));
      return;
    end
    header = words[0];
    trailer = words[words.size()-1];
    mask_start = words.size() - 1 - MASK_WORDS;
    for (int i = 1; i < mask_start; i++) sent.push_back(words[i]);
    check(header == header_word(
          wanted.dropped, event_number, wanted.frame, wanted.before_frames, wanted.after_frames),
          $sformatf(
          "header %016h, expected %016h",
          header,
          header_word(
              wanted.dropped, event_number, wanted.frame, wanted.before_frames, wanted.after_frames
          )
          ));
    event_number = (event_number + 1) % 65536;

    // Records in order, none invented, gaps only with DATA_LOST
    lost = 1'b0;
    if (wanted.mode == EXPIRED) begin
      check(sent.size() == 0 && trailer[53], $sformatf(
            "event of frame %0d after its window left the index: %0d records, DATA_LOST %0d",
            wanted.frame,
            sent.size(),
            trailer[53]
            ));
      if (trailer[53]) lost_events++;
    end else if (wanted.mode == LOSSY) begin
      position = 0;
      foreach (sent[i]) begin
        while (position < wanted.records.size() && wanted.records[position] != sent[i]) begin
          position++;
          lost = 1'b1;
        end
        check(position < wanted.records.size(), $sformatf(
              "event of frame %0d: word %016h is not a record of its window in order",
              wanted.frame,
              sent[i]
              ));
        position++;
      end
      if (position < wanted.records.size()) lost = 1'b1;
      check(!lost || trailer[53], $sformatf(
            "event of frame %0d left out records without DATA_LOST", wanted.frame));
      if (trailer[53]) lost_events++;
    end else begin
      check(sent.size() == wanted.records.size(), $sformatf(
            "event of frame %0d: %0d records, expected %0d",
            wanted.frame,
            sent.size(),
            wanted.records.size()
            ));
      foreach (sent[i]) begin
        if (i < wanted.records.size()) begin
          check(sent[i] == wanted.records[i], $sformatf(
                "event of frame %0d record %0d: %016h, expected %016h",
                wanted.frame,
                i,
                sent[i],
                wanted.records[i]
                ));
        end
      end
    end

    // Masks of the records actually sent
    foreach (masks[l]) masks[l] = '0;
    foreach (sent[i]) begin
      if (sent[i][63:55] == 9'h0D2) add_mask(masks, sent[i]);
    end
    for (int w = 0; w < MASK_WORDS; w++) begin
      check(words[mask_start+w] == mask_word(masks, w), $sformatf(
            "event of frame %0d mask %0d: %016h, expected %016h",
            wanted.frame,
            w,
            words[mask_start+w],
            mask_word(
                masks, w
            )
            ));
    end

    // Trailer
    if (wanted.mode == GAPPED) begin
      check(trailer == trailer_word(
            wanted.truncated, 1'b1, wanted.dropped, wanted.frame, words.size()), $sformatf(
            "event of frame %0d with frames never written: trailer %016h, expected %016h",
            wanted.frame,
            trailer,
            trailer_word(
                wanted.truncated, 1'b1, wanted.dropped, wanted.frame, words.size()
            )
            ));
      if (trailer[53]) lost_events++;
    end else if (wanted.mode != EXACT) begin
      // A window cut by the word limit may also have lost records, so either flag may be set
      truncated = wanted.mode == LOSSY && wanted.truncated && trailer[54];
      check(trailer == trailer_word(
            truncated, trailer[53], wanted.dropped, wanted.frame, words.size()), $sformatf(
            "event of frame %0d trailer %016h, expected %016h apart from DATA_LOST",
            wanted.frame,
            trailer,
            trailer_word(
                truncated, trailer[53], wanted.dropped, wanted.frame, words.size()
            )
            ));
    end else begin
      check(trailer == trailer_word(
            wanted.truncated, 1'b0, wanted.dropped, wanted.frame, words.size()), $sformatf(
            "event of frame %0d trailer %016h, expected %016h",
            wanted.frame,
            trailer,
            trailer_word(
                wanted.truncated, 1'b0, wanted.dropped, wanted.frame, words.size()
            )
            ));
    end
    if (trailer[54] || trailer[53]) count_trunc++;
  endfunction

  function automatic cfg_t random_cfg();
    logic [$bits(cfg_t)+31:0] noise;
    for (int i = 0; i < $bits(cfg_t); i += 32) begin
      noise[i+:32] = $urandom();
    end
    return cfg_t'(noise[$bits(cfg_t)-1:0]);
  endfunction

  // Drive one cycle and check its outputs
  task automatic step();
    @(negedge clk);
    cycle++;

    // Apply a commit at its switch
    if (cycle == switch_cycle) begin
      old_before = before_frames;
      old_after = after_frames;
      old_limit = word_limit;
      old_allowed = 1'b1;
      before_frames = next_before;
      after_frames = next_after;
      word_limit = next_limit;
      latency = next_latency;
      busy_align = next_align;
    end

    // Time base
    rel_valid = 1'b0;
    if (!rst_n) begin
      phase   = 1'b1;
      counter = '1;
    end else if (phase) begin
      phase = 1'b0;
      if (sync_request) begin
        counter = sync_value;
        synced = 1'b1;
        next_release = sync_value;
        sync_request = 1'b0;
      end else begin
        counter++;
      end
    end else begin
      phase = 1'b1;
    end

    // Commit window
    if (commit_pending && cycle == pending_clear_cycle) commit_pending = 1'b0;
    if (!commit_pending && !commit_request) cfg = random_cfg();
    if (commit_request && rst_n && synced && !phase) begin
      commit_pending = 1'b1;
      commit_frame = frame_t'(next_release + COMMIT_LEAD);
      commit_request = 1'b0;
      switch_armed = 1'b1;
      commit_releases = 0;
    end

    // Monitor pulses
    mon_snapshot = rst_n && !phase && snapshot_request;
    mon_clear = 1'b0;
    if (mon_snapshot) snapshot_request = 1'b0;
    mon_read = read_request;
    read_request = 1'b0;

    // Release at the tb's delay. A lowered delay skips frames and a raised one pauses release.
    if (rst_n && synced && !phase && int'(signed'(frame_t'(counter - next_release))) >= align) begin
      next_release = frame_t'(counter - align);
      rel_valid = 1'b1;
      rel_frame = next_release;
      on_release(next_release);
      next_release++;
    end
    if (due_writes.exists(cycle)) begin
      if (rst_n) write_frame(due_writes[cycle]);
      due_writes.delete(cycle);
    end

    // Compact and singles streams
    cluster_valid = 1'b0;
    if (cluster_queue.exists(cycle)) begin
      cluster_valid = rst_n;
      cluster_frame = cluster_queue[cycle].frame;
      cluster_top = cluster_queue[cycle].top;
      cluster_rec_valid = cluster_queue[cycle].valid;
      foreach (cluster_rec[i]) cluster_rec[i] = cluster_queue[cycle].records[i];
      foreach (position_rec[i]) position_rec[i] = cluster_queue[cycle].positions[i];
      foreach (polar_rec[i]) polar_rec[i] = cluster_queue[cycle].polars[i];
      cluster_queue.delete(cycle);
    end
    single_valid = 1'b0;
    if (single_queue.exists(cycle)) begin
      single_valid = rst_n;
      single_frame = single_queue[cycle].frame;
      single_top   = single_queue[cycle].top;
      single_fire  = single_queue[cycle].fire;
      foreach (single_rec[i]) single_rec[i] = single_queue[cycle].records[i];
      single_queue.delete(cycle);
    end
    pair_valid = 1'b0;
    if (pair_queue.exists(cycle)) begin
      pair_valid = rst_n;
      pair_frame = pair_queue[cycle].frame;
      pair_fire  = pair_queue[cycle].fire;
      foreach (pair_rec[i]) pair_rec[i] = pair_queue[cycle].records[i];
      pair_queue.delete(cycle);
    end
    mc_valid = 1'b0;
    if (mc_queue.exists(cycle)) begin
      mc_valid   = rst_n;
      mc_frame   = mc_queue[cycle].frame;
      mult_fire  = mc_queue[cycle].mult_fire;
      mult_rec   = mc_queue[cycle].mult;
      calib_fire = mc_queue[cycle].calib_fire;
      calib_rec  = mc_queue[cycle].calib;
      mc_queue.delete(cycle);
    end

    // L1 accepts, dropped when the model queue is full
    l1a_valid = 1'b0;
    if (accept_request) begin
      accept_t accept;
      l1a_valid = 1'b1;
      l1a_frame = accept_frame;
      accept.frame = accept_frame;
      accept.mode = accept_mode;
      accept.switching = accept_switching;
      accept_request = 1'b0;
      if (rst_n) accepts.push_back(accept);
    end

    axis_tready = $urandom_range(99, 0) < ready_percent;

    @(posedge clk);
    busy_reference();
    if (!rst_n) begin
      reset_count++;
      if (reset_count > 1) begin
        check(!axis_tvalid && !busy, "o_axis_tvalid or o_busy during reset");
      end
      stream.delete();
      stall_previous = 1'b0;
    end else begin
      reset_count = 0;

      // A stalled word holds
      if (stall_previous) begin
        check(axis_tvalid && {axis_tlast, axis_tdata} == stall_word, "stalled word changed");
      end
      stall_previous = axis_tvalid && !axis_tready;
      stall_word = {axis_tlast, axis_tdata};
      if (measuring) begin
        if (axis_tvalid && axis_tready) begin
          body_beats++;
          in_body = !axis_tlast;
        end else if (in_body && stream.size() > 1) begin
          body_gaps++;
        end else if (in_body) begin
          start_gaps++;
        end
      end
      if (axis_tvalid && axis_tready) begin
        if (stream.size() == 0) first_word_cycle = cycle;
        stream.push_back(axis_tdata);
        if (axis_tlast) begin
          if (timing_rewrite && accepts.size() > 0) begin
            rewrite_margin = 2 * (int'(frame_t'(accepts[0].frame + frame_t'(after_frames) +
                INDEX_FRAMES + WORD_READY_FRAMES + align - counter)));
            if (rewrite_margin < closest_rewrite) closest_rewrite = rewrite_margin;
          end
          check_event(stream);
          stream.delete();
        end
      end
      // The rule may lag a switch by up to eight cycles
      if (accepts.size() <= L1A_DEPTH - 6 && (cycle < switch_cycle || cycle >= switch_cycle + 8))
      begin
        check(busy == window_busy, $sformatf(
              "o_busy %0d with the queue below its level, window term %0d, drain bound %0d",
              busy,
              window_busy,
              drain_bound
              ));
      end
      if (drop_event) drop_events++;
      if (trunc_event) trunc_events++;
    end
  endtask

  task automatic run_cycles(int cycles);
    repeat (cycles) step();
  endtask

  task automatic run_frames(int frames);
    run_cycles(2 * frames);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    synced = 1'b0;
    commit_pending = 1'b0;
    commit_request = 1'b0;
    cluster_queue.delete();
    single_queue.delete();
    pair_queue.delete();
    mc_queue.delete();
    pending_frames.delete();
    written.delete();
    released.delete();
    due_writes.delete();
    write_cycle.delete();
    accepts.delete();
    drop_since_event = 1'b0;
    event_number = 0;
    before_frames = 2;
    after_frames = 2;
    word_limit = 4095;
    latency = LATENCY;
    align = ALIGN;
    commit_align = ALIGN;
    busy_align = ALIGN;
    next_align = ALIGN;
    realign_armed = 1'b0;
    switch_armed = 1'b0;
    switch_cycle = -100;
    old_allowed = 1'b0;
    count_events = '0;
    count_drops = '0;
    count_trunc = '0;
    drop_events = 0;
    trunc_events = 0;
    run_cycles(RESET_CYCLES);
    rst_n = 1'b1;
  endtask

  task automatic do_sync(frame_t value);
    sync_value   = value;
    sync_request = 1'b1;
    while (sync_request) step();
  endtask

  // Keep the queue below the busy level, so no accept is dropped
  task automatic accept(frame_t frame, accept_mode_e mode);
    while (accepts.size() >= L1A_DEPTH - 6) step();
    accept_now(frame, mode);
  endtask

  task automatic accept_now(frame_t frame, accept_mode_e mode);
    accept_frame = frame;
    accept_mode = mode;
    accept_request = 1'b1;
    step();
  endtask

  // Wait until every accepted event has left
  task automatic drain(int limit_cycles);
    int waited;
    waited = 0;
    while ((accepts.size() > 0 || stream.size() > 0) && waited < limit_cycles) begin
      step();
      waited++;
    end
    check(accepts.size() == 0 && stream.size() == 0, $sformatf(
          "%0d events still outstanding after %0d cycles", accepts.size(), limit_cycles));
  endtask

  // Start a commit and return once it is pending
  task automatic request_commit(int before_value, int after_value, int limit_value,
                                int latency_value);
    cfg.readout.before_frames = WINDOW_W'(before_value);
    cfg.readout.after_frames = WINDOW_W'(after_value);
    cfg.readout.word_limit = WORD_LIMIT_W'(limit_value);
    cfg.run.latency = LATENCY_W'(latency_value);
    cfg.run.align_delay = ALIGN_W'(commit_align);
    next_align = commit_align;
    next_before = before_value;
    next_after = after_value;
    next_limit = limit_value;
    next_latency = latency_value;
    commit_request = 1'b1;
    while (commit_request) step();
  endtask

  task automatic commit_run(int before_value, int after_value, int limit_value, int latency_value);
    drain(20000);
    request_commit(before_value, after_value, limit_value, latency_value);
    while (commit_pending) step();
    run_frames(40);
    check(
        before_frames == before_value && after_frames == after_value &&
          word_limit == limit_value && latency == latency_value,
        "commit did not switch");
  endtask

  task automatic commit(int before_value, int after_value, int limit_value);
    commit_run(before_value, after_value, limit_value, LATENCY);
  endtask

  // Snapshot between events, then read the readout counters
  task automatic read_counters();
    logic [APB_DATA_W-1:0] expected[3];
    drain(20000);
    run_cycles(20);
    snapshot_request = 1'b1;
    while (snapshot_request) step();
    expected = '{count_events, count_drops, count_trunc};
    for (int k = 0; k < 3; k++) begin
      // The address stays on the bus after the setup cycle, as APB leaves it
      mon_addr = MON_READOUT_BASE + APB_ADDR_W'(4 * k);
      read_request = 1'b1;
      repeat (3) step();
      check(mon_rdata == expected[k], $sformatf(
            "counter %04h read %0d, expected %0d", mon_addr, mon_rdata, expected[k]));
      step();
      check(mon_rdata == '0, $sformatf(
            "counter %04h read data %0d held after its read", mon_addr, mon_rdata));
      mon_addr = '0;
    end
    check(drop_events == int'(count_drops) && trunc_events == int'(count_trunc), $sformatf(
          "%0d drop and %0d truncation pulses, expected %0d and %0d",
          drop_events,
          trunc_events,
          count_drops,
          count_trunc
          ));
  endtask

  task automatic report(string section);
    $display("%s: %0d passed, %0d failed so far, %0d events, %0d with DATA_LOST, %0d busy cycles",
             section, passed, failed, events_seen, lost_events, window_busy_cycles);
  endtask

  // Random accepts, with windows across the frame-number wrap
  task automatic test_events();
    ready_percent = 70;
    run_cycles(21);
    do_sync(frame_t'(65300));
    while (counter != 300) step();
    for (frame_t frame = 65532; frame != 4; frame++) begin
      accept(frame, EXACT);
    end
    for (int i = 0; i < 120; i++) begin
      run_frames($urandom_range(6, 0));
      accept(frame_t'(counter - LATENCY - $urandom_range(200, 0)), EXACT);
    end
    drain(20000);
    read_counters();
    report("events across the wrap");
  endtask

  // Window sizes and the word limit, one step either side of the record count
  task automatic test_word_limit();
    int limits[5] = '{0, 1, 5, 12, 4095};
    foreach (limits[i]) begin
      commit($urandom_range(4, 0), $urandom_range(4, 0), limits[i]);
      for (int k = 0; k < 40; k++) begin
        run_frames($urandom_range(4, 0));
        accept(frame_t'(counter - LATENCY - $urandom_range(100, 0)), EXACT);
      end
    end
    commit(2, 2, 4095);
    read_counters();
    report("word limit");
  endtask

  // Accepts for frames not yet written fill the queue
  task automatic test_queue_full();
    frame_t frame;
    ready_percent = 100;
    drain(20000);
    frame = frame_t'(next_release + 40);
    for (int k = 1; k <= L1A_DEPTH + 4; k++) begin
      accept_now(frame_t'(frame + k), EXACT);
      if (k > L1A_DEPTH) begin
        void'(accepts.pop_back());
        count_drops++;
        drop_since_event = 1'b1;
      end
      run_cycles(3);
      check(busy == (k >= L1A_DEPTH - 4 || window_busy), $sformatf(
            "o_busy %0d with %0d accepts queued, window term %0d", busy, k, window_busy));
    end
    drain(20000);
    read_counters();
    report("queue full");
  endtask

  // Stall longer than the ring in mid-event, and an accept that leaves the index
  task automatic test_long_stall();
    frame_t frame;
    ready_percent = 100;
    heavy = 1'b1;
    run_frames(LATENCY);
    frame = frame_t'(counter - LATENCY);
    accept(frame, LOSSY);
    accept(frame_t'(frame + 1), EXPIRED);
    while (stream.size() < 3) step();
    ready_percent = 0;
    run_frames(RING_WORDS / 16 + 600);
    ready_percent = 60;
    drain(20000);
    heavy = 1'b0;
    check(lost_events >= 2, $sformatf("%0d events with DATA_LOST after the stall", lost_events));
    report("long stall");
  endtask

  // Stall in mid-event until the writer is 12 frames past the reach of the index, which is still
  // short of the accept expiring: the rows of the window are written again, and only the check
  // against the writer keeps their new records out
  task automatic test_row_overwrite();
    int lost_before;
    ready_percent = 100;
    heavy = 1'b1;
    drain(20000);
    run_frames(LATENCY);
    lost_before = lost_events;
    accept(frame_t'(counter - LATENCY), LOSSY);
    while (stream.size() < 3) step();
    ready_percent = 0;
    run_frames(INDEX_FRAMES - (LATENCY - WORD_READY_FRAMES) + 12);
    ready_percent = 60;
    drain(20000);
    heavy = 1'b0;
    check(lost_events == lost_before + 1, $sformatf(
          "row overwrite: %0d events with DATA_LOST, expected 1", lost_events - lost_before));
    report("row overwrite");
  endtask

  // Stall an event over a lowered ALIGN_DELAY whose skip passes over the next frame of every
  // window row. The writer's frame number jumps past the window by more than the index, but the
  // rows are never written again, so the whole window must still be sent.
  task automatic test_skipped_rows();
    frame_t frame;
    int lost_before;
    ready_percent = 100;
    heavy = 1'b1;
    commit_align = 8;
    commit_run(1, 1, 4095, LATENCY);
    drain(20000);
    lost_before = lost_events;

    // Accept and stall the stream after the first record
    frame = frame_t'(counter - LATENCY);
    accept(frame, EXACT);
    while (stream.size() < 2) step();
    ready_percent = 0;

    // Lower the delay once frame F + INDEX_FRAMES - 20 is released. The next release passes over
    // 40 frames, among them F + INDEX_FRAMES - 1 to F + INDEX_FRAMES + 1.
    while (next_release != frame_t'(frame + INDEX_FRAMES - 19)) step();
    align = commit_align;
    $display("skipped rows: accept for frame %0d, skip from release %0d at counter %0d", frame,
             next_release, counter);
    run_frames(20);
    for (int k = -1; k <= 1; k++) begin
      check(frame_available(written, frame_t'(frame + k)), $sformatf(
            "skipped rows: frame %0d is not available by the rule", frame_t'(frame + k)));
    end
    ready_percent = 100;
    drain(20000);
    check(lost_events == lost_before, $sformatf(
          "skipped rows: %0d events with DATA_LOST, expected none", lost_events - lost_before));

    // Return to the usual settings, which pauses release for 40 frames
    heavy = 1'b0;
    commit_align = ALIGN;
    commit(2, 2, 4095);
    align = commit_align;
    run_frames(ALIGN);
    report("skipped rows");
  endtask

  // Full frames in every row and the stream always ready: from its first record on, an event
  // leaves one word a cycle
  task automatic test_full_rate();
    ready_percent = 100;
    heavy = 1'b1;
    drain(20000);
    run_frames(LATENCY);
    body_beats = 0;
    body_gaps  = 0;
    start_gaps = 0;
    measuring  = 1'b1;
    for (int k = 0; k < 12; k++) begin
      accept(frame_t'(counter - LATENCY + 10 * k), EXACT);
    end
    drain(20000);
    measuring = 1'b0;
    in_body = 1'b0;
    heavy = 1'b0;
    $display("full rate: %0d words in events, %0d empty cycles after a header, %0d after a record",
             body_beats, start_gaps, body_gaps);
    check(body_beats > 12 * 5 * FRAME_WORDS_FULL && body_gaps == 0, $sformatf(
          "full rate: %0d words, %0d empty cycles after the first record", body_beats, body_gaps));
    report("full rate");
  endtask

  // The widest window over frames without records: the index is scanned at one frame a cycle, so
  // an event takes at most two cycles a word plus one a window frame plus 16
  task automatic test_wide_window();
    int percent;
    longint start;
    int limit;
    percent = records_percent;
    records_percent = 0;
    ready_percent = 100;
    commit(MAX_WINDOW, MAX_WINDOW, 4095);
    run_frames(200);
    for (int k = 0; k < 4; k++) begin
      drain(20000);
      start = cycle;
      accept(frame_t'(counter - LATENCY - 20 * k), EXACT);
      drain(20000);
      limit = 2 * (MASK_WORDS + 2) + 2 * MAX_WINDOW + 1 + 16;
      $display("wide window: event done %0d cycles after its accept, bound %0d",
               last_event_cycle - start, limit);
      check(last_event_cycle - start <= limit, $sformatf(
            "wide window: event took %0d cycles, bound %0d", last_event_cycle - start, limit));
    end
    records_percent = percent;
    commit(2, 2, 4095);
    report("wide window");
  endtask

  // Accepts whose window has left the index, with the stream always ready: the header, the masks
  // and the trailer leave with at most one idle cycle, after the header
  task automatic test_expired_fast();
    int lost_before;
    ready_percent = 100;
    drain(20000);
    lost_before = lost_events;
    for (int k = 0; k < 3; k++) begin
      accept(frame_t'(counter - LATENCY - 2000 - 10 * k), EXPIRED);
      drain(20000);
      check(last_event_cycle - first_word_cycle <= MASK_WORDS + 2, $sformatf(
            "expired accept: event took %0d cycles from header to trailer, at most %0d",
            last_event_cycle - first_word_cycle,
            MASK_WORDS + 2
            ));
    end
    check(lost_events == lost_before + 3, $sformatf(
          "expired accept: %0d events with DATA_LOST, expected 3", lost_events - lost_before));
    report("expired accept");
  endtask

  // Reset in mid-event, an accept in the first cycle after it, stale ring data never sent
  // Accepts for the oldest frame allowed and random later ones, each sent as soon as o_busy is low,
  // at full load with the stream flowing. Every event must be complete.
  task automatic test_busy_obeyed();
    int taken;
    int busy_cycles;
    int lag;
    longint first_cycle;
    ready_percent = 100;
    commit(2, 2, 4095);
    heavy = 1'b1;
    run_frames(LATENCY + LATE_FRAMES + 40);
    taken = 0;
    busy_cycles = 0;
    closest_rewrite = 2 * INDEX_FRAMES * 2;
    timing_rewrite = 1'b1;
    while (taken < 60) begin
      // Let the last accept reach o_busy, two cycles after it, before the next one
      if (taken > 0) begin
        repeat (2) step();
      end
      while (busy) begin
        step();
        busy_cycles++;
      end

      // Stay one frame inside the limit, because the counter can step before the accept cycle
      lag = (taken % 2 == 0) ? LATENCY + LATE_FRAMES - 1 :
          $urandom_range(LATENCY + LATE_FRAMES - 1, LATENCY + 1);
      if (taken == 30) first_cycle = cycle;
      accept_now(frame_t'(counter - lag), EXACT);
      taken++;
    end

    // Measure the rate once the queue has filled
    $display("busy obeyed: one accept per %0d cycles over the last 30 accepts",
             (cycle - first_cycle) / (taken - 31));
    drain(40000);
    timing_rewrite = 1'b0;
    heavy = 1'b0;
    $display("busy obeyed: %0d accepts, %0d cycles waited, least slack to a rewrite %0d cycles",
             taken, busy_cycles, closest_rewrite);
    check(busy_cycles > 0, "busy obeyed: o_busy never rose");
    read_counters();
    report("busy obeyed");
  endtask

  // Fill the ring at full load with the given window at LATENCY 1,024
  task automatic start_full_load(int before_value, int after_value, int limit_value);
    ready_percent = 100;
    heavy = 1'b1;
    commit_run(before_value, after_value, limit_value, 1024);
    run_frames(1024 + LATE_FRAMES + 40);
  endtask

  // Take an accept for the oldest frame allowed as soon as o_busy is low, and expect it whole
  task automatic accept_oldest(string name);
    int waited;
    int lost_before;
    // Let the last accept reach o_busy, two cycles after it, which the tb samples before the clock
    // edge updates it
    repeat (3) step();
    waited = 3;
    while (busy) begin
      step();
      waited++;
    end
    lost_before = lost_events;
    $display("%s: o_busy low after %0d cycles, accepting frame %0d", name, waited,
             frame_t'(counter - (latency + LATE_FRAMES - 1)));
    accept_now(frame_t'(counter - (latency + LATE_FRAMES - 1)), EXACT);
    check(!busy, $sformatf("%s: o_busy high in the cycle of the oldest-frame accept", name));
    drain(40000);
    check(lost_events == lost_before, $sformatf("%s: the oldest-frame accept lost data", name));
  endtask

  // Four accepts for the oldest frame just ahead of a switch to a larger event bound. The events
  // that start after the switch take the new bound, and the accept after them must be whole.
  task automatic test_busy_switch(string name, int before_value, int limit_value, int new_before,
                                  int new_limit);
    start_full_load(before_value, before_value, limit_value);
    $display("%s: window %0d+%0d limit %0d, switching to %0d+%0d limit %0d", name, before_value,
             before_value, limit_value, new_before, new_before, new_limit);
    request_commit(new_before, new_before, new_limit, 1024);
    while (switch_armed) step();
    while (cycle < switch_cycle - 4) step();

    // Send the accepts in the four cycles before the switch
    accept_switching = 1'b1;
    for (int k = 0; k < 4; k++) begin
      accept_now(frame_t'(counter - (latency + LATE_FRAMES - 1)), LOSSY);
    end
    accept_switching = 1'b0;
    accept_oldest(name);

    // Return to the usual settings
    heavy = 1'b0;
    commit(2, 2, 4095);
    report(name);
  endtask

  // Accepts for the oldest frame allowed at LATENCY 1,024, each sent once o_busy is low. Where the
  // frame bound exceeds the deadline, o_busy falls only on an idle readout, and every such event
  // loses the end of its window.
  task automatic test_busy_idle(int before_value, int accepts_wanted);
    string  name;
    logic   bound_met;
    int     waited;
    int     longest;
    int     lost_before;
    frame_t frame;
    name = $sformatf("idle busy %0d+%0d", before_value, before_value);

    // Lower ALIGN_DELAY to 8 with the commit, then realign the releases, which skips 40 frames
    commit_align = 8;
    ready_percent = 100;
    heavy = 1'b1;
    commit_run(before_value, before_value, 4095, 1024);
    align = commit_align;
    run_frames(1024 + LATE_FRAMES + 40);
    bound_met = frame_bound() <= busy_deadline();
    $display("%s: event bound %0d, frame bound %0d, deadline %0d cycles", name, event_bound(),
             frame_bound(), busy_deadline());
    lost_before = lost_events;
    longest = 0;
    for (int k = 0; k < accepts_wanted; k++) begin
      // Let the last accept reach o_busy, two cycles behind it, then wait for it to fall
      repeat (2) step();
      waited = 1;
      while (busy && waited < 4 * event_bound()) begin
        step();
        waited++;
      end
      check(!busy, $sformatf("%s: o_busy still high %0d cycles after accept %0d", name, waited, k));
      if (busy) break;
      if (k > 0 && !bound_met) check_lone_event(name);
      if (k > 0 && waited > longest) longest = waited;

      // Send the accept and expect the window term to rise behind it
      frame = frame_t'(counter - (latency + LATE_FRAMES - 1));
      accept_now(frame, bound_met ? EXACT : LOSSY);
      repeat (2) step();
      check(busy, $sformatf("%s: o_busy low two cycles after accept %0d", name, k));
    end
    check(longest <= event_bound() + 2, $sformatf(
          "%s: o_busy stayed high %0d cycles behind an accept, event bound %0d",
          name,
          longest,
          event_bound()
          ));

    // An idle readout lowers o_busy two cycles later
    drain(40000);
    repeat (2) step();
    check(!busy, $sformatf("%s: o_busy high on an idle readout", name));
    if (!bound_met) check_lone_event(name);
    $display("%s: %0d accepts, longest wait %0d cycles, %0d with DATA_LOST", name, accepts_wanted,
             longest, lost_events - lost_before);
    if (bound_met) begin
      check(lost_events == lost_before, $sformatf("%s: an accept lost data", name));
    end else begin
      check(lost_events == lost_before + accepts_wanted, $sformatf(
            "%s: %0d events with DATA_LOST, expected %0d",
            name,
            lost_events - lost_before,
            accepts_wanted
            ));
    end

    // Return to the usual settings, which pauses release for 40 frames
    heavy = 1'b0;
    commit_align = ALIGN;
    commit(2, 2, 4095);
    align = commit_align;
    run_frames(ALIGN);
    report(name);
  endtask

  // Records of a lone full-load event against the bound of "Full load": a window frame that meets
  // it is sent whole, and the first one that misses it by more than four cycles is cut short
  function automatic void check_lone_event(string name);
    int frames;
    int margin;
    int sure_frames;
    int possible_frames;
    int delay;
    frames = before_frames + after_frames + 1;
    delay = int'(header_cycle - release_cycle[event_frame]);
    sure_frames = 0;
    possible_frames = 0;
    for (int k = 0; k < frames; k++) begin
      margin = 2 * (INDEX_FRAMES + WORD_READY_FRAMES - before_frames + k) + 7 -
          (delay + FRAME_WORDS_FULL * (k + 1));
      if (margin >= 0 && sure_frames == k) sure_frames++;
      if (margin >= -4 && possible_frames == k) possible_frames++;
    end
    $display("%s: frame %0d, header %0d cycles after its release, %0d records, %0d to %0d frames",
             name, event_frame, delay, event_records, sure_frames, possible_frames);
    check(
        event_records >= FRAME_WORDS_FULL * sure_frames &&
          event_records < FRAME_WORDS_FULL * (possible_frames + 1),
        $sformatf(
        "%s: frame %0d sent %0d records, expected %0d to %0d whole frames of %0d",
        name,
        event_frame,
        event_records,
        sure_frames,
        possible_frames,
        FRAME_WORDS_FULL
        ));
  endfunction

  // An accept for a frame 600 frames ahead, then one for the oldest frame
  task automatic test_busy_early();
    start_full_load(2, 2, 4095);
    drain(20000);
    accept_now(frame_t'(counter + 600), LOSSY);
    repeat (2) step();
    check(busy, "early accept: o_busy low two cycles after an accept 600 frames ahead");
    accept_oldest("early accept");
    heavy = 1'b0;
    commit(2, 2, 4095);
    report("early accept");
  endtask

  task automatic test_reset();
    frame_t start;
    ready_percent = 30;
    run_frames(100);
    start = frame_t'(counter - 400);
    accept(frame_t'(counter - LATENCY), EXACT);
    accept(frame_t'(counter - LATENCY + 1), EXACT);
    while (stream.size() < 4) step();
    do_reset();
    accept(frame_t'(start + 30), EXACT);
    run_cycles(7);
    ready_percent = 80;
    do_sync(start);
    run_frames(LATENCY);
    drain(20000);
    read_counters();
    report("reset");
  endtask

  // Accept each frame of a list once its word has left
  task automatic accept_frames(frame_t commit_at, int offsets[$]);
    foreach (offsets[i]) begin
      accept(frame_t'(commit_at + offsets[i]), BY_RULE);
    end
    drain(40000);
  endtask

  // Lower ALIGN_DELAY at the frame C of a commit, with full frames throughout. The frames from
  // C + d - 29 to C are written 60 cycles after their own release, the frames from C - 29 to
  // C + d - 30 and the frames passed over are never written, and the raise back pauses release.
  task automatic test_lowered_align(int new_align, int window);
    int     skip;
    int     settled_delay;
    int     offsets       [$];
    frame_t frame;
    frame_t first_early;
    frame_t first_written;
    frame_t commit_at;
    string  name;
    name = $sformatf("lowered ALIGN_DELAY %0d to %0d", align, new_align);
    skip = align - new_align;
    ready_percent = 100;
    heavy = 1'b1;
    commit(window, window, 4095);
    run_frames(2 * WORD_READY_FRAMES);

    // Header delay after a write on the usual schedule, with the accept waiting on an idle readout
    frame = frame_t'(next_release - 20);
    accept_now(frame, BY_RULE);
    drain(20000);
    settled_delay = int'(header_cycles[frame] - write_cycle[frame]);

    // Lower the delay, with accepts for nine frames up to C - 8 in counter frame F + 7, which wait
    // for their frames
    commit_align  = new_align;
    realign_armed = 1'b1;
    request_commit(window, window, 4095, LATENCY);
    commit_at = commit_frame;
    first_early = frame_t'(commit_at - ((skip > 13) ? 8 : 16));
    first_written = frame_t'(commit_at + skip - WORD_READY_FRAMES + 1);
    for (int k = 0; k < 9; k++) begin
      frame = frame_t'(first_early + k);
      while (counter != frame_t'(frame + 7)) step();
      accept_now(frame, BY_RULE);
    end
    drain(40000);
    while (commit_pending || switch_armed || cycle < switch_cycle + 8) step();
    check(busy_align == new_align, $sformatf("%s: commit did not switch", name));

    // The first accept for a frame written late starts eight cycles after the write, as usual
    if (!at_or_after(first_early, first_written)) first_early = first_written;
    $display("%s: C = %0d, frame %0d written %0d cycles after its release, header %0d cycles later",
             name, commit_at, first_early, write_cycle[first_early] - release_cycle[first_early],
             header_cycles[first_early] - write_cycle[first_early]);
    if (window == 0) begin
      check(header_cycles[first_early] - write_cycle[first_early] == settled_delay, $sformatf(
            "%s: header of frame %0d %0d cycles after its write, expected %0d",
            name,
            first_early,
            header_cycles[first_early] - write_cycle[first_early],
            settled_delay
            ));
    end

    // Frames around the jump, once their words have left
    while (int'(signed'(frame_t'(counter - commit_at))) < LATENCY + 2 * skip + 8) step();
    offsets = {};
    if (window == 0) begin
      for (int k = -33; k <= skip + 3; k++) offsets.push_back(k);
    end else begin
      offsets = '{-33, -30, skip - 31, skip - 29, -3, 0, 2, skip - 1, skip + 1, skip + 3};
    end
    accept_frames(commit_at, offsets);

    // Raise the delay back, which pauses release, and accept frames around the pause
    commit_align  = ALIGN;
    realign_armed = 1'b1;
    request_commit(window, window, 4095, LATENCY);
    commit_at = commit_frame;
    while (commit_pending || switch_armed || cycle < switch_cycle + 8) step();
    while (int'(signed'(frame_t'(counter - commit_at))) < LATENCY + 8) step();
    offsets = {};
    if (window == 0) begin
      for (int k = -31; k <= 2; k++) offsets.push_back(k);
    end else begin
      offsets = '{-33, -30, -27, -3, 0, 3};
    end
    accept_frames(commit_at, offsets);
    heavy = 1'b0;
    commit(2, 2, 4095);
    read_counters();
    report(name);
  endtask

  // After a sync, with ALIGN_DELAY lowered from 48 to 8 at C = S + 72 and LATENCY 1,024, an accept
  // for a frame passed over, in counter frame F + 1,024 while o_busy is low
  task automatic test_busy_passed_over();
    frame_t frame;
    int     lost_before;
    do_reset();
    ready_percent = 100;
    run_cycles(11);
    do_sync(frame_t'(4000));
    commit_align  = 8;
    realign_armed = 1'b1;
    request_commit(2, 2, 4095, 1024);
    check(commit_frame == frame_t'(4072), $sformatf(
          "passed over: commit frame %0d, expected S + 72", commit_frame));
    frame = frame_t'(commit_frame + 20);
    while (counter != frame_t'(frame + 1024)) step();
    lost_before = lost_events;
    check(!busy, "passed over: o_busy high on an idle readout");
    accept_now(frame, BY_RULE);
    drain(20000);
    check(lost_events == lost_before + 1, "passed over: no DATA_LOST for a window never written");
    read_counters();
    report("passed over");
  endtask

  // After a sync at LATENCY 200, an accept for frame S - 1 in counter frame F + LATENCY + 511 while
  // o_busy is low, whose window starts before the sync
  task automatic test_busy_before_sync();
    frame_t frame;
    frame_t sync_frame;
    int     lost_before;
    do_reset();
    ready_percent = 100;
    run_cycles(7);
    sync_frame = frame_t'(9000);
    do_sync(sync_frame);
    request_commit(2, 2, 4095, 200);
    while (commit_pending || switch_armed) step();
    frame = frame_t'(sync_frame - 1);
    while (counter != frame_t'(frame + 200 + LATE_FRAMES - 1)) step();
    lost_before = lost_events;
    check(!busy, "before sync: o_busy high on an idle readout");
    accept_now(frame, BY_RULE);
    drain(20000);
    check(lost_events == lost_before + 1, "before sync: no DATA_LOST for a window before the sync");
    read_counters();
    report("before sync");
  endtask

  initial begin
    int unsigned seed;
    // The simulator seed applies unless +seed=N is given
    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_tct_readout: %0d mask words", MASK_WORDS);
    do_reset();

    test_events();
    test_word_limit();
    test_queue_full();
    test_full_rate();
    test_wide_window();
    test_expired_fast();
    test_row_overwrite();
    test_long_stall();
    test_skipped_rows();
    test_busy_obeyed();
    test_busy_switch("switch to a wider window", 2, 4095, 12, 4095);
    test_busy_switch("switch to a higher word limit", 12, 100, 12, 4095);
    test_busy_early();
    test_busy_idle(13, 6);
    test_busy_idle(20, 6);
    test_busy_idle(31, 6);
    test_reset();
    test_lowered_align(36, 0);
    test_lowered_align(35, 0);
    test_lowered_align(24, 2);
    test_lowered_align(47, 0);
    test_lowered_align(19, 2);
    test_busy_passed_over();
    test_busy_before_sync();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_tct_readout: %0d checks failed", failed);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tct_readout: timed out");
  end

endmodule

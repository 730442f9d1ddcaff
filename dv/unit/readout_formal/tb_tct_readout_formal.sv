// Readout unit test, formal build

module tb_tct_readout_formal;
  import tct_pkg::*;
  import tct_readout_ref_pkg::*;

  localparam int MAX_REPORTS = 30;
  localparam int RESET_CYCLES = 4;
  localparam int ALIGN = ALIGN_DELAY_MIN;
  localparam int PAUSE_FRAMES = 20;
  localparam int ROUNDS = (ALIGN_DELAY_MAX - ALIGN_DELAY_MIN) / PAUSE_FRAMES;
  localparam int CLUSTER_DELAY = 9;
  localparam int MC_DELAY = 3;

  typedef struct {
    frame_t frame;
    logic   top;
  } cluster_in_t;

  typedef struct {
    frame_t  frame;
    record_t mult;
  } mc_in_t;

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
  logic mc_valid = 1'b0;
  frame_t mc_frame = '0;
  logic mult_fire = 1'b0;
  record_t mult_rec = '0;
  logic l1a_valid = 1'b0;
  frame_t l1a_frame = '0;
  logic busy;
  logic axis_tvalid;
  logic [63:0] axis_tdata;
  logic axis_tlast;
  logic axis_tready = 1'b1;
  cfg_t cfg = cfg_reset();
  logic commit_pending = 1'b0;
  frame_t commit_frame = '0;
  logic [APB_DATA_W-1:0] mon_rdata;
  logic drop_event;
  logic trunc_event;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int align = ALIGN;
  frame_t next_release = '0;
  logic sync_request = 1'b0;
  frame_t sync_value = '0;
  logic commit_request = 1'b0;
  frame_t clear_frame = '0;
  cluster_in_t cluster_queue[longint];
  mc_in_t mc_queue[longint];
  frame_data pending_frames[frame_t];
  frame_data written[frame_t];
  logic released[frame_t];
  frame_t accepts[$];
  logic accept_request = 1'b0;
  frame_t accept_frame = '0;
  int stall_left = 0;
  int before_frames = RESET_BEFORE;
  int after_frames = RESET_AFTER;
  int event_number = 0;
  int events_seen = 0;
  record_t stream[$];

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
      .i_cluster_rec_valid('0),
      .i_cluster_rec      ('0),
      .i_position_rec     ('0),
      .i_polar_rec        ('0),
      .i_single_valid     (1'b0),
      .i_single_frame     ('0),
      .i_single_top       (1'b0),
      .i_single_fire      ('0),
      .i_single_rec       ('0),
      .i_pair_valid       (1'b0),
      .i_pair_frame       ('0),
      .i_pair_fire        ('0),
      .i_pair_rec         ('0),
      .i_mc_valid         (mc_valid),
      .i_mc_frame         (mc_frame),
      .i_mult_fire        (mult_fire),
      .i_mult_rec         (mult_rec),
      .i_calib_fire       ('0),
      .i_calib_rec        ('0),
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
      .i_mon_snapshot     (1'b0),
      .i_mon_clear        (1'b0),
      .i_mon_read         (1'b0),
      .i_mon_addr         ('0),
      .o_mon_rdata        (mon_rdata),
      .o_drop_event       (drop_event),
      .o_trunc_event      (trunc_event)
  );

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

  // One multiplicity record and no cluster in each frame, delivered like the trigger units do
  function automatic void make_frame(frame_t frame);
    frame_data data;
    mc_in_t mc;
    data = new();
    for (int half = 0; half < 2; half++) begin
      cluster_queue[cycle+CLUSTER_DELAY+half] = '{frame: frame, top: half == 0};
    end
    mc.frame = frame;
    mc.mult  = {9'h0D6, 23'($urandom()), 16'($urandom()), frame};
    data.words.push_back(mc.mult);
    mc_queue[cycle+MC_DELAY] = mc;
    pending_frames[frame] = data;
  endfunction

  // Frame F is written at the release of F + 30
  function automatic void on_release(frame_t frame);
    frame_t final_frame;
    released[frame] = 1'b1;
    if (released.exists(frame_t'(frame - EVAL_OFFSET))) make_frame(frame_t'(frame - EVAL_OFFSET));
    final_frame = frame_t'(frame - WORD_READY_FRAMES);
    if (pending_frames.exists(final_frame)) begin
      written[final_frame] = pending_frames[final_frame];
      pending_frames.delete(final_frame);
    end
    if (commit_pending && frame == clear_frame) commit_pending = 1'b0;
  endfunction

  // Compare one event with the records of its window that the rule keeps available
  function automatic void check_event(record_t words[$]);
    frame_t frame;
    record_t wanted[$];
    link_masks_t masks;
    int count;
    if (accepts.size() == 0) begin
      check(1'b0, $sformatf("event of %0d words without an accept", words.size()));
      return;
    end
    frame = accepts.pop_front();
    for (int k = -before_frames; k <= after_frames; k++) begin
      if (frame_available(written, frame_t'(frame + k))) begin
        foreach (written[frame_t'(frame+k)].words[i]) begin
          wanted.push_back(written[frame_t'(frame+k)].words[i]);
        end
      end
    end
    foreach (masks[l]) masks[l] = '0;
    count = wanted.size() + MASK_WORDS + 2;
    wanted.push_front(header_word(1'b0, event_number, frame, before_frames, after_frames));
    for (int w = 0; w < MASK_WORDS; w++) wanted.push_back(mask_word(masks, w));
    wanted.push_back(trailer_word(1'b0, 1'b0, 1'b0, frame, count));
    check(words.size() == wanted.size(), $sformatf(
          "event of frame %0d has %0d words, expected %0d", frame, words.size(), wanted.size()));
    foreach (words[i]) begin
      if (i < wanted.size()) begin
        check(words[i] == wanted[i], $sformatf(
              "event of frame %0d word %0d: %016h, expected %016h", frame, i, words[i], wanted[i]));
      end
    end
    event_number = (event_number + 1) % 65536;
    events_seen++;
  endfunction

  // Drive one cycle and take the stream
  task automatic step();
    @(negedge clk);
    cycle++;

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

    // Commit request, cleared at the release of C + 32
    if (commit_request && rst_n && synced && !phase) begin
      commit_pending = 1'b1;
      commit_frame   = frame_t'(next_release + COMMIT_LEAD);
      clear_frame    = frame_t'(commit_frame + COMMIT_HOLD);
      commit_request = 1'b0;
    end

    // Release at the tb's delay. A raised delay pauses release.
    if (rst_n && synced && !phase && int'(signed'(frame_t'(counter - next_release))) >= align) begin
      next_release = frame_t'(counter - align);
      rel_valid = 1'b1;
      rel_frame = next_release;
      on_release(next_release);
      next_release++;
    end

    // Records
    cluster_valid = 1'b0;
    if (cluster_queue.exists(cycle)) begin
      cluster_valid = 1'b1;
      cluster_frame = cluster_queue[cycle].frame;
      cluster_top   = cluster_queue[cycle].top;
      cluster_queue.delete(cycle);
    end
    mc_valid = 1'b0;
    if (mc_queue.exists(cycle)) begin
      mc_valid  = 1'b1;
      mc_frame  = mc_queue[cycle].frame;
      mult_fire = 1'b1;
      mult_rec  = mc_queue[cycle].mult;
      mc_queue.delete(cycle);
    end

    // Accepts and stalls
    l1a_valid = accept_request;
    l1a_frame = accept_frame;
    if (accept_request) accepts.push_back(accept_frame);
    accept_request = 1'b0;
    axis_tready = stall_left == 0;
    if (stall_left > 0) stall_left--;

    @(posedge clk);
    if (rst_n && axis_tvalid && axis_tready) begin
      stream.push_back(axis_tdata);
      if (axis_tlast) begin
        check_event(stream);
        stream.delete();
      end
    end
  endtask

  task automatic run_frames(int frames);
    repeat (2 * frames) step();
  endtask

  task automatic accept_now(frame_t frame);
    accept_frame   = frame;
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

  // Commit a readout window and wait for its switch at the write of frame C
  task automatic commit_window(int before_value, int after_value);
    cfg.readout.before_frames = WINDOW_W'(before_value);
    cfg.readout.after_frames = WINDOW_W'(after_value);
    commit_request = 1'b1;
    while (commit_request) step();
    while (!written.exists(commit_frame)) step();
    run_frames(4);
    before_frames = before_value;
    after_frames  = after_value;
  endtask

  // Two accepts for different frames with one-frame windows, the second served as soon as the
  // first event's trailer is issued, while the stream stalls. The older frame goes first in even
  // rounds and second in odd ones. Each round raises ALIGN_DELAY, which pauses release, so no row
  // is written again while the events are read and both must be whole.
  task automatic test_back_to_back();
    frame_t newest;
    frame_t older;
    frame_t newer;
    commit_window(0, 0);
    for (int round = 0; round < ROUNDS; round++) begin
      align += PAUSE_FRAMES;
      run_frames(2);
      newest = frame_t'(next_release - 1 - WORD_READY_FRAMES);
      older = frame_t'(newest - 2 - round);
      newer = frame_t'(newest - round % 2);
      stall_left = 2 + round;
      accept_now((round % 2 == 0) ? older : newer);
      step();
      accept_now((round % 2 == 0) ? newer : older);
      drain(4 * PAUSE_FRAMES);
      run_frames(PAUSE_FRAMES);
    end
    check(events_seen == 2 * ROUNDS, $sformatf(
          "back to back: %0d events, expected %0d", events_seen, 2 * ROUNDS));
    $display("back to back: %0d passed, %0d failed so far, %0d events", passed, failed,
             events_seen);
  endtask

  initial begin
    int unsigned seed;
    // The simulator seed applies unless +seed=N is given
    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (RESET_CYCLES) step();
    rst_n = 1'b1;
    run_frames(10);
    sync_value   = frame_t'(65500);
    sync_request = 1'b1;
    while (sync_request) step();
    run_frames(2 * WORD_READY_FRAMES);

    test_back_to_back();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_tct_readout_formal: %0d checks failed", failed);
    end
    $finish;
  end

  initial begin
    #2_000_000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tct_readout_formal: timed out");
  end

endmodule

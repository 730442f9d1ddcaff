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
  localparam int JUMP_FRAMES = 40;
  localparam int ACCEPT_SPACING = 10;
  localparam int PAUSE_GAP = 30;
  localparam int GAP_PERIOD = 64;
  localparam int WRAP_FRAMES = 65_536 - 2 * ALIGN_DELAY_MAX;

  typedef struct {
    frame_t frame;
    logic   top;
  } cluster_in_t;

  typedef struct {
    frame_t  frame;
    record_t mult;
  } mc_in_t;

  typedef struct {
    frame_t  frame;
    record_t records[$];
    logic    lost;
  } expected_t;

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
  frame_t row_frame[INDEX_FRAMES];
  logic row_written[INDEX_FRAMES] = '{default: 1'b0};
  frame_t last_written = '0;
  expected_t accepts[$];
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

  // Frame F is written at the release of F + 30 when F was released, with or without records
  function automatic void on_release(frame_t frame);
    frame_t final_frame;
    released[frame] = 1'b1;
    if (released.exists(frame_t'(frame - EVAL_OFFSET))) make_frame(frame_t'(frame - EVAL_OFFSET));
    final_frame = frame_t'(frame - WORD_READY_FRAMES);
    if (released.exists(final_frame)) begin
      if (pending_frames.exists(final_frame)) begin
        written[final_frame] = pending_frames[final_frame];
      end else begin
        written[final_frame] = new();
      end
      row_frame[final_frame%INDEX_FRAMES] = final_frame;
      row_written[final_frame%INDEX_FRAMES] = 1'b1;
      last_written = final_frame;
      pending_frames.delete(final_frame);
      released.delete(final_frame);
    end
    if (commit_pending && frame == clear_frame) commit_pending = 1'b0;
  endfunction

  // A release passed over is never written, nor is the frame 30 before it
  function automatic void pass_over(frame_t frame);
    released.delete(frame_t'(frame - WORD_READY_FRAMES));
    pending_frames.delete(frame_t'(frame - WORD_READY_FRAMES));
  endfunction

  // A frame is available while its row was written since reset and still holds its frame number
  function automatic logic available(frame_t frame);
    return row_written[frame%INDEX_FRAMES] && row_frame[frame%INDEX_FRAMES] == frame;
  endfunction

  // Expect the records of the window that are available now
  function automatic expected_t expect_window(frame_t frame);
    expected_t wanted;
    wanted.frame = frame;
    wanted.lost  = 1'b0;
    for (int k = -before_frames; k <= after_frames; k++) begin
      if (available(frame_t'(frame + k))) begin
        foreach (written[frame_t'(frame+k)].words[i]) begin
          wanted.records.push_back(written[frame_t'(frame+k)].words[i]);
        end
      end else begin
        wanted.lost = 1'b1;
      end
    end
    return wanted;
  endfunction

  // Compare one event with the oldest expected one
  function automatic void check_event(record_t words[$]);
    expected_t expected;
    record_t wanted[$];
    link_masks_t masks;
    int count;
    if (accepts.size() == 0) begin
      check(1'b0, $sformatf("event of %0d words without an accept", words.size()));
      return;
    end
    expected = accepts.pop_front();
    wanted   = expected.records;
    foreach (masks[l]) masks[l] = '0;
    count = wanted.size() + MASK_WORDS + 2;
    wanted.push_front(header_word(1'b0, event_number, expected.frame, before_frames, after_frames));
    for (int w = 0; w < MASK_WORDS; w++) wanted.push_back(mask_word(masks, w));
    wanted.push_back(trailer_word(1'b0, expected.lost, 1'b0, expected.frame, count));
    check(words.size() == wanted.size(), $sformatf(
          "event of frame %0d has %0d words, expected %0d",
          expected.frame,
          words.size(),
          wanted.size()
          ));
    foreach (words[i]) begin
      if (i < wanted.size()) begin
        check(words[i] == wanted[i], $sformatf(
              "event of frame %0d word %0d: %016h, expected %016h",
              expected.frame,
              i,
              words[i],
              wanted[i]
              ));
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
      for (frame_t skipped = next_release; skipped != frame_t'(counter - align); skipped++) begin
        pass_over(skipped);
      end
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

  // Accept a frame whose window is available now and must stay so until it is read
  task automatic accept_whole(frame_t frame);
    expected_t wanted;
    wanted = expect_window(frame);
    check(!wanted.lost, $sformatf("setup: window of frame %0d not written", frame));
    accepts.push_back(wanted);
    accept_frame   = frame;
    accept_request = 1'b1;
    step();
  endtask

  // Accept a frame whose event must come without records and with DATA_LOST
  task automatic accept_lost(frame_t frame);
    expected_t wanted;
    wanted.frame = frame;
    wanted.lost  = 1'b1;
    accepts.push_back(wanted);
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
      accept_whole((round % 2 == 0) ? older : newer);
      step();
      accept_whole((round % 2 == 0) ? newer : older);
      drain(4 * PAUSE_FRAMES);
      run_frames(PAUSE_FRAMES);
    end
    check(events_seen == 2 * ROUNDS, $sformatf(
          "back to back: %0d events, expected %0d", events_seen, 2 * ROUNDS));
    $display("back to back: %0d passed, %0d failed so far, %0d events", passed, failed,
             events_seen);
  endtask

  // Stall the stream and send three events, each once the one before has been read, so that a
  // fourth accept, for a frame three back from the newest written, waits in the queue
  task automatic fill_stalled(output frame_t waiting, input logic waiting_lost);
    stall_left = 1_000_000_000;
    for (int k = 0; k < 3; k++) begin
      accept_whole(last_written);
      run_frames(ACCEPT_SPACING);
    end
    waiting = frame_t'(last_written - 3);
    if (waiting_lost) begin
      accept_lost(waiting);
    end else begin
      accept_whole(waiting);
    end
  endtask

  // An accept waits behind a stalled stream while a lowered ALIGN_DELAY makes the written frame
  // jump far past it. Release then pauses, so its row is never written again and it must be whole.
  task automatic test_jump_wait();
    frame_t waiting;
    int events_before;
    events_before = events_seen;
    run_frames(2 * INDEX_FRAMES);
    fill_stalled(waiting, 1'b0);

    // Lower the delay and pause release after the first write past the gap
    align -= JUMP_FRAMES;
    while (frame_t'(last_written - waiting) < frame_t'(JUMP_FRAMES)) step();
    align += JUMP_FRAMES;
    run_frames(10);
    $display("jump: writer %0d frames past the waiting accept of frame %0d",
             frame_t'(last_written - waiting), waiting);
    check(available(waiting), $sformatf("setup: row of frame %0d written again", waiting));

    stall_left = 0;
    drain(200);
    check(events_seen == events_before + 4, $sformatf(
          "jump: %0d events, expected 4", events_seen - events_before));
    $display("jump: %0d passed, %0d failed so far", passed, failed);
  endtask

  // An accept waits behind a stalled stream until the writer has passed 65,536 frames beyond it
  // and its row holds the frame of the same number again. The event must come without records
  // and with DATA_LOST.
  task automatic test_wrap_wait();
    frame_t waiting;
    int events_before;
    longint frames;
    longint next_report;
    events_before = events_seen;
    fill_stalled(waiting, 1'b1);

    // Run until the waiting frame's number is written again, then pause release
    frames = 0;
    next_report = 16_384;
    while (frames < WRAP_FRAMES || !available(
        waiting
    )) begin
      run_frames(1);
      frames++;
      if (frames >= next_report) begin
        $display("wrap: %0d frames on a stalled stream", frames);
        next_report += 16_384;
      end
    end
    align += JUMP_FRAMES;
    run_frames(10);
    $display("wrap: frame %0d written again after %0d frames on a stalled stream", waiting, frames);

    stall_left = 0;
    drain(200);
    check(events_seen == events_before + 4, $sformatf(
          "wrap: %0d events, expected 4", events_seen - events_before));
    $display("wrap: %0d passed, %0d failed so far", passed, failed);
  endtask

  // The same wait while release pauses and jumps past PAUSE_GAP frames in turn, so that the
  // writer never writes more than four frames in a row. The frame number advances by GAP_PERIOD in
  // every turn, which divides 65,536, and the first turn is sized so that the waiting frame's
  // number is written in every later one.
  task automatic test_wrap_gaps();
    frame_t waiting;
    int events_before;
    int pause_frames;
    longint frames;
    longint next_report;
    events_before = events_seen;
    run_frames(2 * JUMP_FRAMES);
    fill_stalled(waiting, 1'b1);
    pause_frames = PAUSE_GAP + int'(frame_t'(waiting - PAUSE_GAP - next_release)) % GAP_PERIOD;

    // Pause, jump and run, until the waiting frame's number is written again
    frames = 0;
    next_report = 16_384;
    while (frames < WRAP_FRAMES || !available(
        waiting
    )) begin
      align += 2 * GAP_PERIOD;
      run_frames(pause_frames);
      align -= 2 * GAP_PERIOD;
      run_frames(GAP_PERIOD - PAUSE_GAP);
      frames += pause_frames + GAP_PERIOD - PAUSE_GAP;
      pause_frames = PAUSE_GAP;
      if (frames >= next_report) begin
        $display("wrap with gaps: %0d frames on a stalled stream", frames);
        next_report += 16_384;
      end
    end
    align += JUMP_FRAMES;
    run_frames(10);
    $display("wrap with gaps: frame %0d written again after %0d frames", waiting, frames);

    stall_left = 0;
    drain(200);
    check(events_seen == events_before + 4, $sformatf(
          "wrap with gaps: %0d events, expected 4", events_seen - events_before));
    $display("wrap with gaps: %0d passed, %0d failed so far", passed, failed);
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
    test_jump_wait();
    test_wrap_wait();
    test_wrap_gaps();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_tct_readout_formal: %0d checks failed", failed);
    end
    $finish;
  end

  initial begin
    #4_000_000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tct_readout_formal: timed out");
  end

endmodule

// Trigger word proof harness

module tct_trig_out_check
  import tct_pkg::*;
#(
    localparam int ACC_W = $clog2(ALIGN_DELAY_MAX - ALIGN_DELAY_MIN + WORD_READY_FRAMES + 2)
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input frame_t                        i_sync_frame,
    input logic        [    ALIGN_W-1:0] i_align_delay,
    input logic        [  LATENCY_W-1:0] i_latency,
    input cfg_trig_t                     i_trig,
    input logic                          i_single_valid,
    input frame_t                        i_single_frame,
    input logic                          i_single_top,
    input logic        [NUM_SINGLES-1:0] i_single_fire,
    input logic                          i_pair_valid,
    input frame_t                        i_pair_frame,
    input logic        [  NUM_PAIRS-1:0] i_pair_fire,
    input logic                          i_mc_valid,
    input frame_t                        i_mc_frame,
    input logic                          i_mult_fire,
    input calib_fire_t                   i_calib_fire,
    input logic                          i_mon_snapshot,
    input logic                          i_mon_clear,
    input logic        [ APB_ADDR_W-1:0] i_mon_addr,
    input logic        [      ACC_W-1:0] i_watch_slot
);

  localparam int LATENCY_LIMIT = WORD_READY_FRAMES + TRIG_RING_FRAMES;
  localparam int LATE_MARGIN = WORD_READY_FRAMES + 1;
  localparam int ELAPSED_W = 8;
  localparam int RING_W = $clog2(TRIG_RING_FRAMES);
  localparam int TAG_W = FRAME_W - RING_W;
  localparam logic [LATENCY_W-1:0] LATENCY_RESET = LATENCY_W'(256);

  typedef logic [ELAPSED_W-1:0] elapsed_t;
  typedef logic [TRIG_RING_FRAMES-1:0][TRIG_BITS+TAG_W-1:0] ring_words_t;

  function automatic logic frame_after(input frame_t frame, input frame_t target);
    return frame_reached(frame, target) && (frame != target);
  endfunction

  logic                          started_r = 1'b0;
  logic                          phase_r;
  frame_t                        counter_r;
  elapsed_t                      elapsed_r;
  frame_t                        sync_frame_r;
  logic        [    ALIGN_W-1:0] align_delay_r;
  logic        [  LATENCY_W-1:0] latency_r;
  cfg_trig_t                     trig_r;
  logic                          pending_r;
  cfg_t                          cfg;
  frame_t                        due_frame;
  logic                          rel_valid;
  logic                          released_any_r;
  frame_t                        last_rel_r;

  logic                          trig_valid;
  logic        [  TRIG_BITS-1:0] trig_word;
  frame_t                        trig_frame;
  logic                          trig_late;
  logic                          late_event;
  logic        [ APB_DATA_W-1:0] mon_rdata;
  logic                          source_valid;
  logic        [NUM_SOURCES-1:0] source;

  // Reference
  logic                          late_mode;
  logic        [  LATENCY_W-1:0] target;
  frame_t                        expected_frame;
  logic                          expected_valid;

  // Invariant terms
  logic                          first_cycle;
  elapsed_t                      span;
  logic                          switch_done;
  logic                          read_switched;
  logic                          queued;
  frame_t                        written_last;
  logic                          word_sent;
  ring_words_t                   ring_words;
  logic        [     RING_W-1:0] read_slot;
  logic        [      TAG_W-1:0] read_tag;
  logic        [      TAG_W-1:0] load_tag;
  logic                          in_array;
  logic        [      ACC_W-1:0] watch_slot_r;
  logic        [      ACC_W-1:0] pointer_slot;
  logic        [      ACC_W-1:0] pointer_next_slot;
  logic        [            2:0] slot_holds;
  frame_t                        pointer_next;
  logic                          pointer_lemma;

  tct_trig_out u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_phase         (phase_r),
      .i_frame         (counter_r),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (due_frame),
      .i_sync_frame    (sync_frame_r),
      .i_synced        (started_r),
      .i_align_delay   (align_delay_r),
      .i_single_valid  (i_single_valid),
      .i_single_frame  (i_single_frame),
      .i_single_top    (i_single_top),
      .i_single_fire   (i_single_fire),
      .i_pair_valid    (i_pair_valid),
      .i_pair_frame    (i_pair_frame),
      .i_pair_fire     (i_pair_fire),
      .i_mc_valid      (i_mc_valid),
      .i_mc_frame      (i_mc_frame),
      .i_mult_fire     (i_mult_fire),
      .i_calib_fire    (i_calib_fire),
      .i_cfg           (cfg),
      .i_commit_pending(pending_r),
      .i_commit_frame  (sync_frame_r),
      .i_out_enable    (1'b1),
      .i_mon_snapshot  (i_mon_snapshot),
      .i_mon_clear     (i_mon_clear),
      .i_mon_addr      (i_mon_addr),
      .o_trig_valid    (trig_valid),
      .o_trig_word     (trig_word),
      .o_trig_frame    (trig_frame),
      .o_trig_late     (trig_late),
      .o_late_event    (late_event),
      .o_source_valid  (source_valid),
      .o_source        (source),
      .o_mon_rdata     (mon_rdata)
  );

  // Reset in the first cycle, then run synchronized from frame S in phase 0
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r == i_rst_n);

  // Count frames since S, saturating, so that no check depends on the frame count wrapping
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      phase_r <= 1'b0;
      counter_r <= i_sync_frame;
      elapsed_r <= '0;
      sync_frame_r <= i_sync_frame;
      align_delay_r <= i_align_delay;
      latency_r <= i_latency;
      trig_r <= i_trig;
    end else begin
      phase_r <= !phase_r;
      if (phase_r) begin
        counter_r <= counter_r + FRAME_W'(1);
        if (elapsed_r != '1) begin
          elapsed_r <= elapsed_r + 1'b1;
        end
      end
    end
  end

  // Hold a legal alignment delay and a latency that the eight-frame ring can serve
  assume property (@(posedge i_clk) !started_r || (align_delay_r >= ALIGN_W'(ALIGN_DELAY_MIN)
      && align_delay_r <= ALIGN_W'(ALIGN_DELAY_MAX) && latency_r >= LATENCY_W'(LATENCY_MIN)
      && latency_r <= LATENCY_W'(align_delay_r) + LATENCY_W'(LATENCY_LIMIT)));

  // Commit the configuration for frame S, pending until the release of S + 32
  always_comb begin
    cfg = '0;
    cfg.run.align_delay = align_delay_r;
    cfg.run.latency = latency_r;
    cfg.trig = trig_r;
  end

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      pending_r <= 1'b1;
    end else if (rel_valid && elapsed_r == ELAPSED_W'(align_delay_r) + ELAPSED_W'(COMMIT_HOLD)) begin
      pending_r <= 1'b0;
    end
  end

  // Release frame R in phase 0 of counter R + ALIGN_DELAY, from S on
  assign due_frame = counter_r - FRAME_W'(align_delay_r);
  assign rel_valid = started_r && !phase_r && (released_any_r || elapsed_r == ELAPSED_W'(align_delay_r));

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      released_any_r <= 1'b0;
    end else if (rel_valid) begin
      released_any_r <= 1'b1;
      last_rel_r <= due_frame;
    end
  end

  // Deliver sources only for an open frame before its word is finalized, as the unit checks
  assume property (@(posedge i_clk) !i_single_valid || (u_dut.acc_released_r[i_single_frame[ACC_W-1:0]]
      && u_dut.acc_tag_r[i_single_frame[ACC_W-1:0]] == i_single_frame
      && frame_after(
      i_single_frame + FRAME_W'(WORD_READY_FRAMES - 1), u_dut.rel_last_r
  )));

  assume property (@(posedge i_clk) !i_pair_valid || (u_dut.acc_released_r[i_pair_frame[ACC_W-1:0]]
      && u_dut.acc_tag_r[i_pair_frame[ACC_W-1:0]] == i_pair_frame
      && frame_after(
      i_pair_frame + FRAME_W'(WORD_READY_FRAMES - 1), u_dut.rel_last_r
  )));

  assume property (@(posedge i_clk) !i_mc_valid || (u_dut.acc_released_r[i_mc_frame[ACC_W-1:0]]
      && u_dut.acc_tag_r[i_mc_frame[ACC_W-1:0]] == i_mc_frame
      && frame_after(
      i_mc_frame + FRAME_W'(WORD_READY_FRAMES - 1), u_dut.rel_last_r
  )));

  // Expect the word of frame X - T in phase P of counter frame X, from frame S on. On time T is
  // LATENCY and P is 0, late T is ALIGN_DELAY + 31 and P is 1.
  assign late_mode = latency_r < LATENCY_W'(align_delay_r) + LATENCY_W'(LATE_MARGIN);
  assign target = late_mode ? LATENCY_W'(align_delay_r) + LATENCY_W'(LATE_MARGIN) : latency_r;
  assign expected_frame = counter_r - FRAME_W'(target);
  assign expected_valid = started_r && (phase_r == late_mode) && (elapsed_r >= ELAPSED_W'(target));

`ifdef TCT_PROOF_WORD
  // Every frame from S on has one word, at its target cycle, and no other word leaves
  a_word_exact :
  assert property (@(posedge i_clk) !started_r || (trig_valid == expected_valid
      && (!expected_valid || (trig_frame == expected_frame && trig_late == late_mode))));
`endif

  // Induction invariants, proved in every task. SPAN counts the frames released after S and
  // saturates with the elapsed count.
  assign first_cycle = (elapsed_r == '0) && !phase_r;
  assign span = elapsed_r - ELAPSED_W'(align_delay_r) - ELAPSED_W'(!phase_r);
  assign switch_done = released_any_r && (span >= ELAPSED_W'(WORD_READY_FRAMES));
  assign read_switched = (elapsed_r + ELAPSED_W'(2) >= ELAPSED_W'(latency_r)) || elapsed_r >= ELAPSED_W'(254);
  assign queued = elapsed_r >= ELAPSED_W'(2) && !read_switched;
  assign written_last = last_rel_r - FRAME_W'(WORD_READY_FRAMES) - FRAME_W'(phase_r);
  assign read_slot = u_dut.u_ring.read_frame_r[RING_W-1:0];
  assign read_tag = u_dut.u_ring.read_frame_r[FRAME_W-1:RING_W];
  assign load_tag = u_dut.u_ring.load_frame_r[FRAME_W-1:RING_W];
  assign in_array = (elapsed_r + 1'b1 >= ELAPSED_W'(latency_r) || elapsed_r == '1)
      && (latency_r >= LATENCY_W'(align_delay_r) + LATENCY_W'(LATE_MARGIN + 2));
  assign word_sent = !late_mode && (elapsed_r >= ELAPSED_W'(latency_r));

  // Check the timebase model against the elapsed count
  a_elapsed :
  assert property (@(posedge i_clk) !started_r || elapsed_r == '1
      || counter_r - sync_frame_r == FRAME_W'(elapsed_r));

  a_released_any :
  assert property (@(posedge i_clk) !started_r || released_any_r == ((elapsed_r > ELAPSED_W'(align_delay_r))
      || (elapsed_r == ELAPSED_W'(align_delay_r) && phase_r)));

  a_last_release :
  assert property (@(posedge i_clk) !started_r || !released_any_r
      || last_rel_r == counter_r - FRAME_W'(align_delay_r) - FRAME_W'(!phase_r));

  a_pending :
  assert property (@(posedge i_clk) !started_r || pending_r == !(released_any_r
      && span >= ELAPSED_W'(COMMIT_HOLD)));

  // Check that the first cycle after reset starts from the reset values
  a_reset_values :
  assert property (@(posedge i_clk) !started_r || !first_cycle || (u_dut.ptr_r == '0
      && !u_dut.switched_r && !u_dut.switch_armed_r && u_dut.latency_r == LATENCY_RESET));

  // Check the finalize pointer and the gather window
  a_started :
  assert property (@(posedge i_clk) !started_r || (u_dut.started_r == released_any_r
      && (!released_any_r || u_dut.rel_last_r == last_rel_r)));

  a_pointer :
  assert property (@(posedge i_clk) !started_r || first_cycle || u_dut.ptr_r == ((released_any_r
      && span >= ELAPSED_W'(WORD_READY_FRAMES)) ? last_rel_r - FRAME_W'(WORD_READY_FRAMES - 1)
      : sync_frame_r));

  // Check that no release jump is pending while ALIGN_DELAY is held
  a_no_jump :
  assert property (@(posedge i_clk) !started_r || !u_dut.jump_pending_r);

  // A slot holds frame LAST - BACK once that frame is released, for BACK up to 127
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_slot_r <= i_watch_slot;
    end
  end

  assign pointer_slot = u_dut.ptr_r[ACC_W-1:0];
  assign pointer_next_slot = pointer_slot + 1'b1;

  for (genvar index = 0; index < 3; index++) begin : g_slot
    logic   [ACC_W-1:0] slot;
    logic   [ACC_W-1:0] back;
    frame_t             frame;

    assign slot = (index == 0) ? watch_slot_r : (index == 1) ? pointer_slot : pointer_next_slot;
    assign back = last_rel_r[ACC_W-1:0] - slot;
    assign frame = last_rel_r - FRAME_W'(back);
    assign slot_holds[index] = !released_any_r || (ELAPSED_W'(back) > span)
        || (u_dut.acc_released_r[slot] && u_dut.acc_tag_r[slot] == frame);
  end

  assign pointer_next = u_dut.ptr_r + 1'b1;
  assign pointer_lemma = !released_any_r || ((u_dut.acc_released_r[pointer_slot]
      && u_dut.acc_tag_r[pointer_slot] == u_dut.ptr_r) && (u_dut.ptr_r == last_rel_r
      || (u_dut.acc_released_r[pointer_next_slot] && u_dut.acc_tag_r[pointer_next_slot]
      == pointer_next)));

  // Each task proves its own assertions and takes as assumptions only what an earlier task proved
`ifdef TCT_PROOF_WINDOW
  // Prove the slot rule for a free slot, which stands for every slot
  a_slot_open :
  assert property (@(posedge i_clk) !started_r || slot_holds[0]);
`endif

`ifdef TCT_PROOF_LEMMA
  // Take the slot rule at the two slots that the unit reads next, and prove that they hold their
  // frames
  assume property (@(posedge i_clk) !started_r || (slot_holds[1] && slot_holds[2]));

  a_pointer_slot :
  assert property (@(posedge i_clk) !started_r || pointer_lemma);
`endif

`ifdef TCT_PROOF_WORD
  assume property (@(posedge i_clk) !started_r || pointer_lemma);

  a_next_slot :
  assert property (@(posedge i_clk) !started_r || !released_any_r || (span == '0 && phase_r)
      || (u_dut.next_released_r && u_dut.next_tag_r == u_dut.ptr_r));
`endif

  // Check the switch to the committed configuration, at the finalize of frame S
  a_switch_armed :
  assert property (@(posedge i_clk) !started_r || first_cycle || switch_done
      || (!u_dut.switched_r && u_dut.switch_armed_r));

  a_switched :
  assert property (@(posedge i_clk) !started_r || !switch_done || u_dut.switch_armed_r == 1'b0
      && u_dut.switched_r == (pending_r || (span == ELAPSED_W'(COMMIT_HOLD) && phase_r)));

  a_latency :
  assert property (@(posedge i_clk) !started_r || first_cycle || (switch_done
      ? u_dut.latency_r == latency_r : u_dut.latency_r == LATENCY_RESET));

`ifdef TCT_PROOF_WORD
  // Check the LATENCY generations of the ring. The commit's generation is taken in the fourth
  // cycle and waits until the read due at S + LATENCY, unless that read comes first.
  a_generation_request :
  assert property (@(posedge i_clk) !started_r || (u_dut.u_ring.new_open_r == (!first_cycle
      && (pending_r || (span == ELAPSED_W'(COMMIT_HOLD) && phase_r)))
      && u_dut.u_ring.new_ready_r == (u_dut.u_ring.new_open_r && elapsed_r != '0)
      && u_dut.u_ring.new_done_r == (u_dut.u_ring.new_open_r && elapsed_r >= ELAPSED_W'(2))));

  // The ring computes these from its inputs and the counter one cycle ahead of their use
  a_generation_inputs :
  assert property (@(posedge i_clk) !started_r || first_cycle || (u_dut.u_ring.pop_ahead_r
      == counter_r + FRAME_W'(phase_r ? 3 : 2) && u_dut.u_ring.load_due_r == counter_r
      + FRAME_W'(phase_r) && u_dut.u_ring.new_reach_r == sync_frame_r + FRAME_W'(latency_r)
      && u_dut.u_ring.new_offset_r == FRAME_W'(latency_r) - FRAME_W'(2) && u_dut.u_ring.keep_r == '0
      && (elapsed_r >= ELAPSED_W'(2) || u_dut.u_ring.new_limit_r == sync_frame_r
      + FRAME_W'(LATENCY_RESET) - FRAME_W'(2))));

  a_generations :
  assert property (@(posedge i_clk) !started_r || (u_dut.u_ring.read_offset_r == (read_switched
      ? FRAME_W'(latency_r) - FRAME_W'(2) : FRAME_W'(LATENCY_RESET) - FRAME_W'(2))
      && u_dut.u_ring.wait_valid_r[0] == queued && (!queued || (u_dut.u_ring.wait_first_r[0]
      == sync_frame_r && u_dut.u_ring.wait_reach_r[0] == sync_frame_r + FRAME_W'(latency_r)
      && u_dut.u_ring.wait_offset_r[0] == FRAME_W'(latency_r) - FRAME_W'(2)
      && u_dut.u_ring.limit_r == sync_frame_r + FRAME_W'(LATENCY_RESET) - FRAME_W'(2)))));
`endif

`ifdef TCT_PROOF_WORD
  // Check the finalized word and the late path
  a_finalized :
  assert property (@(posedge i_clk) !started_r || (u_dut.fin_valid_r == (switch_done && phase_r)
      && (!switch_done || (u_dut.fin_frame_r == last_rel_r - FRAME_W'(WORD_READY_FRAMES)
      && u_dut.fin_late_r == late_mode))));

  a_late_path :
  assert property (@(posedge i_clk) !started_r || (u_dut.late_wait_r == (u_dut.fin_valid_r
      && late_mode) && u_dut.late_go_r == (switch_done && late_mode && !phase_r)));

  // Check the ring, its read schedule and the last word sent on time. A read leaves in phase 0,
  // waits through the next phase 0 and returns its data in phase 1.
  a_read_stages :
  assert property (@(posedge i_clk) !started_r || (u_dut.u_ring.read_issued_r == phase_r
      && u_dut.u_ring.read_wait_r == (!phase_r && !first_cycle)
      && u_dut.u_ring.read_pending_r == (phase_r && elapsed_r != '0)));

  a_read_frame :
  assert property (@(posedge i_clk) !started_r || first_cycle || u_dut.u_ring.read_frame_r
      == (phase_r ? ((elapsed_r + ELAPSED_W'(2) >= ELAPSED_W'(latency_r) || elapsed_r >= ELAPSED_W'(254))
      ? counter_r + FRAME_W'(2) - FRAME_W'(latency_r) : counter_r + FRAME_W'(2) - FRAME_W'(LATENCY_RESET))
      : ((elapsed_r + 1'b1 >= ELAPSED_W'(latency_r) || elapsed_r == '1)
      ? counter_r + FRAME_W'(1) - FRAME_W'(latency_r) : counter_r + FRAME_W'(1) - FRAME_W'(LATENCY_RESET))));

  a_load_frame :
  assert property (@(posedge i_clk) !started_r || !u_dut.u_ring.read_pending_r
      || u_dut.u_ring.load_frame_r == ((elapsed_r + 1'b1 >= ELAPSED_W'(latency_r) || elapsed_r == '1)
      ? counter_r + FRAME_W'(1) - FRAME_W'(latency_r) : counter_r + FRAME_W'(1) - FRAME_W'(LATENCY_RESET)));

  assign ring_words = u_dut.u_ring.u_ring.u_words.o_words;

  // The RAM takes the read in phase 1 and moves the array data to its output in phase 0
  a_ram_request :
  assert property (@(posedge i_clk) !started_r || (phase_r ? (u_dut.u_ring.u_ring.g_flops.req_read_r
      && !u_dut.u_ring.u_ring.req_we_r && u_dut.u_ring.u_ring.req_addr_r == read_slot
      && !u_dut.u_ring.u_ring.g_flops.array_read_r) : (!u_dut.u_ring.u_ring.g_flops.req_read_r
      && u_dut.u_ring.u_ring.g_flops.array_read_r == u_dut.u_ring.read_wait_r)));

  // The frame is written in the phase 1 after its read when LATENCY is ALIGN_DELAY + 32
  a_passed :
  assert property (@(posedge i_clk) !started_r || !(u_dut.u_ring.read_wait_r
      || u_dut.u_ring.read_pending_r) || u_dut.u_ring.passed_hit_r == ((elapsed_r + 1'b1
      >= ELAPSED_W'(latency_r) || elapsed_r == '1) && latency_r == LATENCY_W'(align_delay_r)
      + LATENCY_W'(LATE_MARGIN + 1)));

  // The read sees the written flag of its issue cycle, and the array holds the frame when it was
  // written at least one phase 1 before the read
  a_read_written :
  assert property (@(posedge i_clk) !started_r || !phase_r || u_dut.u_ring.read_written_r
      == u_dut.u_ring.ring_written_r[read_slot]);

  a_read_array :
  assert property (@(posedge i_clk) !started_r || !u_dut.u_ring.read_wait_r
      || (u_dut.u_ring.u_ring.g_flops.array_rdata_r[TRIG_BITS+:TAG_W] == ring_words[read_slot][TRIG_BITS+:TAG_W]
      && (u_dut.u_ring.read_written_r && u_dut.u_ring.u_ring.g_flops.array_rdata_r[TRIG_BITS+:TAG_W]
      == read_tag) == in_array));

  a_load_array :
  assert property (@(posedge i_clk) !started_r || !u_dut.u_ring.read_pending_r
      || ((u_dut.u_ring.load_written_r && u_dut.u_ring.u_ring.g_flops.rdata_r[TRIG_BITS+:TAG_W]
      == load_tag) == in_array));

  for (genvar slot = 0; slot < TRIG_RING_FRAMES; slot++) begin : g_ring
    logic   [RING_W-1:0] back;
    frame_t              written_back;

    assign back = written_last[RING_W-1:0] - RING_W'(slot);
    assign written_back = written_last - FRAME_W'(back);

    a_ring_written :
    assert property (@(posedge i_clk) !started_r || u_dut.u_ring.ring_written_r[slot] == (!late_mode
        && switch_done && span >= ELAPSED_W'(WORD_READY_FRAMES) + ELAPSED_W'(phase_r) + ELAPSED_W'(back)));

    // A write reaches the array a cycle after its request, so the entry written in the last
    // phase 1 is still in the request register in phase 0
    a_ring_tag :
    assert property (@(posedge i_clk) !started_r || !u_dut.u_ring.ring_written_r[slot]
        || ((u_dut.u_ring.u_ring.req_we_r && u_dut.u_ring.u_ring.req_addr_r == RING_W'(slot))
        ? u_dut.u_ring.u_ring.req_wdata_r[TRIG_BITS+:TAG_W]
        : ring_words[slot][TRIG_BITS+:TAG_W]) == written_back[FRAME_W-1:RING_W]);
  end

  a_ram_write :
  assert property (@(posedge i_clk) !started_r || phase_r || first_cycle
      || (u_dut.u_ring.u_ring.req_we_r == (!late_mode && switch_done) && (!u_dut.u_ring.u_ring.req_we_r
      || (u_dut.u_ring.u_ring.req_addr_r == written_last[RING_W-1:0]
      && u_dut.u_ring.u_ring.req_wdata_r[TRIG_BITS+:TAG_W] == written_last[FRAME_W-1:RING_W]))));

  a_sent :
  assert property (@(posedge i_clk) !started_r || (u_dut.u_ring.sent_any_r == word_sent
      && (!word_sent || u_dut.u_ring.sent_last_r == counter_r - FRAME_W'(latency_r))));
`endif

endmodule

// Trigger word proof harness

module tct_trig_out_check
  import tct_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input frame_t                      i_sync_frame,
    input logic      [    ALIGN_W-1:0] i_align_delay,
    input logic      [  LATENCY_W-1:0] i_latency,
    input cfg_trig_t                   i_trig,
    input frame_t                      i_watch_frame,
    input logic                        i_single_valid,
    input logic      [            4:0] i_single_age,
    input logic                        i_single_top,
    input logic      [NUM_SINGLES-1:0] i_single_fire
);

  localparam int LATENCY_LIMIT = WORD_READY_FRAMES + TRIG_RING_FRAMES;
  localparam int LATE_MARGIN = WORD_READY_FRAMES + 1;

  logic                       started_r = 1'b0;
  logic                       phase_r;
  frame_t                     counter_r;
  frame_t                     sync_frame_r;
  logic      [   ALIGN_W-1:0] align_delay_r;
  logic      [ LATENCY_W-1:0] latency_r;
  cfg_trig_t                  trig_r;
  frame_t                     watch_r;
  logic                       pending_r;
  cfg_t                       cfg;
  frame_t                     due_frame;
  logic                       rel_valid;
  logic                       released_any_r;
  frame_t                     last_rel_r;
  frame_t                     single_frame;
  frame_t                     hold_lag;
  logic      [            4:0] released_span_r;

  logic                       trig_valid;
  logic      [ TRIG_BITS-1:0] trig_word;
  frame_t                     trig_frame;
  logic                       trig_late;
  logic                       late_event;
  logic      [APB_DATA_W-1:0] mon_rdata;
  logic                       source_valid;
  logic      [NUM_SOURCES-1:0] source;

  logic                       late_mode;
  frame_t                     target;
  frame_t                     deadline;
  logic                       watch_released_r;
  logic      [           1:0] watch_sent_r;
  logic                       watch_out;
  logic                       on_target;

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
      .i_single_frame  (single_frame),
      .i_single_top    (i_single_top),
      .i_single_fire   (i_single_fire),
      .i_pair_valid    (1'b0),
      .i_pair_frame    ('0),
      .i_pair_fire     ('0),
      .i_mc_valid      (1'b0),
      .i_mc_frame      ('0),
      .i_mult_fire     (1'b0),
      .i_calib_fire    ('0),
      .i_cfg           (cfg),
      .i_commit_pending(pending_r),
      .i_commit_frame  (sync_frame_r),
      .i_out_enable    (1'b1),
      .i_mon_snapshot  (1'b0),
      .i_mon_clear     (1'b0),
      .i_mon_addr      ('0),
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

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      phase_r <= 1'b0;
      counter_r <= i_sync_frame;
      sync_frame_r <= i_sync_frame;
      align_delay_r <= i_align_delay;
      latency_r <= i_latency;
      trig_r <= i_trig;
      watch_r <= i_watch_frame;
    end else begin
      phase_r <= !phase_r;
      if (phase_r) begin
        counter_r <= counter_r + FRAME_W'(1);
      end
    end
  end

  // Hold a legal alignment delay and a latency that the eight-frame ring can serve
  assume property (@(posedge i_clk) !started_r || (align_delay_r >= ALIGN_W'(ALIGN_DELAY_MIN)
      && align_delay_r <= ALIGN_W'(ALIGN_DELAY_MAX) && latency_r >= LATENCY_W'(LATENCY_MIN)
      && latency_r <= LATENCY_W'(align_delay_r) + LATENCY_W'(LATENCY_LIMIT)));

  // Commit the configuration for frame S and later, ending 32 frames after it
  always_comb begin
    cfg = '0;
    cfg.run.align_delay = align_delay_r;
    cfg.run.latency = latency_r;
    cfg.trig = trig_r;
  end

  assign hold_lag = due_frame - sync_frame_r - FRAME_W'(COMMIT_HOLD);

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      pending_r <= 1'b1;
    end else if (rel_valid && !hold_lag[FRAME_W-1]) begin
      pending_r <= 1'b0;
    end
  end

  // Release frame R in phase 0 of counter R + ALIGN_DELAY, from S on
  // A flag rather than a frame comparison keeps the releases going after the frame count wraps.
  assign due_frame = counter_r - FRAME_W'(align_delay_r);
  assign rel_valid = started_r && !phase_r && (released_any_r || due_frame == sync_frame_r);

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      released_any_r <= 1'b0;
      released_span_r <= '0;
    end else if (rel_valid) begin
      released_any_r <= 1'b1;
      last_rel_r <= due_frame;
      if (released_any_r && released_span_r != '1) begin
        released_span_r <= released_span_r + 1'b1;
      end
    end
  end

  // Singles of a released frame arrive after its evaluation and before its word is finalized
  assign single_frame = last_rel_r - FRAME_W'(i_single_age);

  assume property (@(posedge i_clk) !i_single_valid || (released_any_r && !rel_valid
      && i_single_age >= 5'(EVAL_OFFSET) && i_single_age < 5'(WORD_READY_FRAMES - 1)
      && i_single_age <= released_span_r));

  // Follow one frame
  assign late_mode = latency_r < LATENCY_W'(align_delay_r) + LATENCY_W'(LATE_MARGIN);
  assign target = late_mode ? watch_r + FRAME_W'(align_delay_r) + FRAME_W'(LATE_MARGIN)
      : watch_r + FRAME_W'(latency_r);
  assign deadline = target + FRAME_W'(1);
  assign watch_out = trig_valid && trig_frame == watch_r;
  assign on_target = (counter_r == target) && (phase_r == late_mode) && (trig_late == late_mode);

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_released_r <= 1'b0;
      watch_sent_r <= '0;
    end else begin
      if (rel_valid && due_frame == watch_r) begin
        watch_released_r <= 1'b1;
      end
      if (watch_out && watch_sent_r != 2'd3) begin
        watch_sent_r <= watch_sent_r + 2'd1;
      end
    end
  end

  // A word leaves only for a released frame, once, at its target cycle
  a_released :
  assert property (@(posedge i_clk) !started_r || !watch_out || watch_released_r);

  a_once :
  assert property (@(posedge i_clk) !started_r || !watch_out || watch_sent_r == '0);

  a_on_target :
  assert property (@(posedge i_clk) !started_r || !watch_out || on_target);

  // The word of a released frame has left by its deadline
  a_left :
  assert property (@(posedge i_clk) !started_r || !watch_released_r
      || !(counter_r == deadline && !phase_r) || watch_sent_r == 2'd1);

endmodule

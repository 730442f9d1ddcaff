// Trigger word checks

module tct_trig_out_sva
  import tct_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_phase,
    input frame_t               i_frame,
    input logic                 i_rel_valid,
    input frame_t               i_rel_frame,
    input logic   [ALIGN_W-1:0] i_align_delay,
    input cfg_t                 i_cfg,
    input logic                 i_commit_pending,
    input frame_t               i_commit_frame,
    input logic                 out_valid_r,
    input logic                 out_late_r,
    input frame_t               o_trig_frame
);

  localparam int LATE_MARGIN = WORD_READY_FRAMES + 1;
  localparam int SPAN = 2 * (LATENCY_MAX + ALIGN_DELAY_MAX + LATE_MARGIN + 1);

  localparam logic [LATENCY_W-1:0] LATENCY_RESET = LATENCY_W'(256);

  logic                   sent_any_r;
  frame_t                 sent_last_r;
  frame_t                 since_sent;
  logic                   pending_r;
  logic   [LATENCY_W-1:0] latency_r;
  logic   [LATENCY_W-1:0] latency_prev_r;
  frame_t                 latency_frame_r;
  logic                   switching;
  logic   [LATENCY_W-1:0] latency_now;
  logic   [LATENCY_W-1:0] latency_prev_now;
  frame_t                 latency_frame_now;
  frame_t                 since_change;
  logic   [LATENCY_W-1:0] word_latency;
  logic                   settled_r;

  default clocking @(posedge i_clk);
  endclocking

  // Checks stop while a commit is pending, because a changed latency may drop words. The disable
  // condition is not sampled, so the registered copy covers the last pending cycle.
  default disable iff ($sampled(
      !i_rst_n
  ) || i_commit_pending || pending_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_any_r <= 1'b0;
    end else if (out_valid_r) begin
      sent_any_r  <= 1'b1;
      sent_last_r <= o_trig_frame;
    end
  end

  assign since_sent = o_trig_frame - sent_last_r;

  // Follow the latency of each frame, the new value from frame C on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      latency_r <= LATENCY_RESET;
      latency_prev_r <= LATENCY_RESET;
      latency_frame_r <= '0;
    end else begin
      pending_r <= i_commit_pending;
      if (pending_r && !i_commit_pending) begin
        latency_r <= i_cfg.run.latency;
        latency_prev_r <= latency_r;
        latency_frame_r <= i_commit_frame;
      end
    end
  end

  // Take the new value already in the cycle in which PENDING falls, because the checks resume in
  // that cycle and the first word under the new latency can leave in it
  assign switching = pending_r && !i_commit_pending;
  assign latency_now = switching ? i_cfg.run.latency : latency_r;
  assign latency_prev_now = switching ? latency_r : latency_prev_r;
  assign latency_frame_now = switching ? i_commit_frame : latency_frame_r;
  assign since_change = o_trig_frame - latency_frame_now;
  assign word_latency = (settled_r || !since_change[FRAME_W-1]) ? latency_now : latency_prev_now;

  // Hold the new latency once a word of frame C or later has left, because words leave in frame
  // order and the comparison with C wraps after 2^15 frames
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b1;
    end else if (i_commit_pending) begin
      settled_r <= 1'b0;
    end else if (out_valid_r && !since_change[FRAME_W-1]) begin
      settled_r <= 1'b1;
    end
  end

  // Words leave in frame order, so each at most once
  a_word_once :
  assert property (out_valid_r && sent_any_r |-> since_sent != '0 && !since_sent[FRAME_W-1]);

  // A word leaves at its target frame, or late in phase 1 of F + ALIGN_DELAY + 31
  a_word_on_target :
  assert property (out_valid_r |-> (out_late_r
      ? (i_phase && i_frame == o_trig_frame + FRAME_W'(i_align_delay) + FRAME_W'(LATE_MARGIN))
      : (!i_phase && i_frame == o_trig_frame + FRAME_W'(word_latency))));

  // Every released frame has its word
  // Keep this property to the team simulator, because the open-source simulator of this
  // flow takes no property local variable across this delay
`ifndef VERILATOR
  property p_word_leaves;
    frame_t frame;
    (i_rel_valid,
    frame = i_rel_frame
    ) |-> ##[1:SPAN] (out_valid_r && o_trig_frame == frame);
  endproperty

  a_word_leaves :
  assert property (p_word_leaves);
`endif

endmodule

bind tct_trig_out tct_trig_out_sva u_trig_out_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_phase         (i_phase),
    .i_frame         (i_frame),
    .i_rel_valid     (i_rel_valid),
    .i_rel_frame     (i_rel_frame),
    .i_align_delay   (i_align_delay),
    .i_cfg           (i_cfg),
    .i_commit_pending(i_commit_pending),
    .i_commit_frame  (i_commit_frame),
    .out_valid_r     (out_valid_r),
    .out_late_r      (out_late_r),
    .o_trig_frame    (o_trig_frame)
);

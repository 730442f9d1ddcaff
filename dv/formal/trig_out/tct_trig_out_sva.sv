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

  // A word leaves within SPAN / 2 frames of its frame, and commits are at least this many frames
  // apart, so the changes of this many commits cover every word still to leave
  localparam int COMMIT_SPACING = COMMIT_LEAD + COMMIT_HOLD + 1;
  localparam int HISTORY = 2 + (SPAN / 2) / COMMIT_SPACING;

  logic                   sent_any_r;
  frame_t                 sent_last_r;
  frame_t                 since_sent;
  logic                   pending_r;
  logic                   switching;
  logic   [  HISTORY-1:0] change_valid_r;
  logic   [  HISTORY-1:0] change_settled_r;
  frame_t                 change_first_r   [HISTORY];
  logic   [LATENCY_W-1:0] change_latency_r [HISTORY];
  logic   [LATENCY_W-1:0] base_latency_r;
  logic   [LATENCY_W-1:0] word_latency;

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

  // Keep the LATENCY of the last commits, newest first, each for the frames from its C on. A
  // change is settled once a word of its C or later has left, because words leave in frame order
  // and every later word then takes it or a newer one.
  assign switching  = pending_r && !i_commit_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      change_valid_r <= '0;
      change_settled_r <= '0;
      base_latency_r <= LATENCY_W'(RESET_LATENCY);
    end else begin
      pending_r <= i_commit_pending;
      for (int index = 0; index < HISTORY; index++) begin
        if (out_valid_r && change_valid_r[index] && frame_reached(
                o_trig_frame, change_first_r[index]
            )) begin
          change_settled_r[index] <= 1'b1;
        end
      end
      if (switching) begin
        if (change_valid_r[HISTORY-1]) begin
          base_latency_r <= change_latency_r[HISTORY-1];
        end
        change_valid_r   <= {change_valid_r[HISTORY-2:0], 1'b1};
        change_settled_r <= {change_settled_r[HISTORY-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (switching) begin
      change_first_r[0]   <= i_commit_frame;
      change_latency_r[0] <= i_cfg.run.latency;
      for (int index = 1; index < HISTORY; index++) begin
        change_first_r[index]   <= change_first_r[index-1];
        change_latency_r[index] <= change_latency_r[index-1];
      end
    end
  end

  // Take the newest change at or before the word's frame, and stop at a settled one
  always_comb begin
    logic found;
    found = 1'b0;
    word_latency = base_latency_r;
    for (int index = 0; index < HISTORY; index++) begin
      if (!found && change_valid_r[index] && (change_settled_r[index] || frame_reached(
              o_trig_frame, change_first_r[index]
          ))) begin
        word_latency = change_latency_r[index];
        found = 1'b1;
      end
    end
  end

  // A change leaves the history only when a newer one is settled
  a_history_kept :
  assert property (disable iff ($sampled(
      !i_rst_n
  )) switching && change_valid_r[HISTORY-1] |-> |change_settled_r[HISTORY-2:0]);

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

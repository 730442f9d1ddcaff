// Trigger output commit checks

module tct_commit_trig_sva
  import tct_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input cfg_t                                   i_cfg,
    input logic                                   i_commit_pending,
    input frame_t                                 i_commit_frame,
    input logic                                   due,
    input frame_t                                 ptr_r,
    input logic                                   switched_r,
    input logic                                   switch_armed_r,
    input logic   [TRIG_BITS-1:0][     SRC_W-1:0] map_r,
    input logic   [TRIG_BITS-1:0][PRESCALE_W-1:0] prescale_r,
    input logic   [LATENCY_W-1:0]                 latency_r
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Frames before C use the old configuration whole
  a_trig_before_commit :
  assert property (due && i_commit_pending && !frame_reached(
      ptr_r, i_commit_frame
  ) |-> !switch_armed_r);

  // Frame C and later use the committed configuration whole, with the prescaler counts restarted
  a_trig_from_commit :
  assert property (due && i_commit_pending && !switched_r && frame_reached(
      ptr_r, i_commit_frame
  ) |-> switch_armed_r);

  // The unit has switched by the time the commit ends
  a_trig_switched :
  assert property ($fell(
      i_commit_pending
  ) |-> map_r == $past(
      i_cfg.trig.map
  ) && prescale_r == $past(
      i_cfg.trig.prescale
  ) && latency_r == $past(
      i_cfg.run.latency
  ));

endmodule

bind tct_trig_out tct_commit_trig_sva u_commit_trig_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (i_cfg),
    .i_commit_pending(i_commit_pending),
    .i_commit_frame  (i_commit_frame),
    .due             (due),
    .ptr_r           (ptr_r),
    .switched_r      (switched_r),
    .switch_armed_r  (switch_armed_r),
    .map_r           (map_r),
    .prescale_r      (prescale_r),
    .latency_r       (latency_r)
);

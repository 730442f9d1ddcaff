// Commit switch checks of the singles and histogram units

module tct_commit_switch_sva
  import tct_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_valid,
    input frame_t i_frame,
    input logic   i_commit_pending,
    input frame_t i_commit_frame,
    input logic   switched_r,
    input logic   switch_now
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Frames before C keep the old settings, and C and later take the committed ones
  a_before_commit :
  assert property (i_valid && i_commit_pending && !frame_reached(
      i_frame, i_commit_frame
  ) |-> !switched_r && !switch_now);

  a_from_commit :
  assert property (i_valid && i_commit_pending && frame_reached(
      i_frame, i_commit_frame
  ) |-> switched_r || switch_now);

  // The unit has switched by the time the commit ends
  a_switched :
  assert property ($fell(i_commit_pending) |-> switched_r);

endmodule

// Bind the same checks to each unit that switches on one flag
bind tct_single tct_commit_switch_sva u_commit_switch_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (i_valid),
    .i_frame         (i_frame),
    .i_commit_pending(i_commit_pending),
    .i_commit_frame  (i_commit_frame),
    .switched_r      (switched_r),
    .switch_now      (switch_now)
);

bind tct_hist tct_commit_switch_sva u_commit_switch_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (i_valid),
    .i_frame         (i_frame),
    .i_commit_pending(i_commit_pending),
    .i_commit_frame  (i_commit_frame),
    .switched_r      (switched_r),
    .switch_now      (switch_now)
);

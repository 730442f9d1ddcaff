// Commit checks

module tct_commit_sva
  import tct_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_rel_valid,
    input cfg_t              i_cfg,
    input logic              i_commit_pending,
    input frame_t            i_commit_frame,
    input frame_t            candidate_frame,
    input energy_t           threshold_r,
    input logic    [K_W-1:0] hit_window_r,
    input energy_t           threshold_sel,
    input logic    [K_W-1:0] hit_window_sel
);

  frame_t since_commit;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  assign since_commit = candidate_frame - i_commit_frame;

  // Frames before C use the old configuration whole
  a_before_commit :
  assert property (i_rel_valid && i_commit_pending && since_commit[FRAME_W-1]
      |-> threshold_sel == threshold_r && hit_window_sel == hit_window_r);

  // Frames from C on use the committed configuration whole
  a_from_commit :
  assert property (i_rel_valid && i_commit_pending && !since_commit[FRAME_W-1]
      |-> threshold_sel == i_cfg.cluster.seed_threshold
      && hit_window_sel == i_cfg.cluster.hit_window);

  // The unit has switched by the time the commit ends
  a_switched :
  assert property ($fell(
      i_commit_pending
  ) |-> ##1 threshold_r == $past(
      i_cfg.cluster.seed_threshold, 2
  ) && hit_window_r == $past(
      i_cfg.cluster.hit_window, 2
  ));

endmodule

bind tct_seed tct_commit_sva u_commit_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rel_valid     (i_rel_valid),
    .i_cfg           (i_cfg),
    .i_commit_pending(i_commit_pending),
    .i_commit_frame  (i_commit_frame),
    .candidate_frame (candidate_frame),
    .threshold_r     (threshold_r),
    .hit_window_r    (hit_window_r),
    .threshold_sel   (threshold_sel),
    .hit_window_sel  (hit_window_sel)
);

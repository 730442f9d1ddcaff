// Multiplicity and calibration commit checks

module tct_commit_mc_sva
  import tct_pkg::*;
#(
    localparam int CLUSTER_CFG_W = $bits(cfg_mult_t) + 2
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input cfg_t                           i_cfg,
    input logic                           i_commit_pending,
    input frame_t                         i_commit_frame,
    input logic                           i_rel_valid,
    input frame_t                         i_rel_frame,
    input logic                           i_valid,
    input frame_t                         i_frame,
    input cfg_calib_t                     rel_active_r,
    input cfg_calib_t                     rel_cfg,
    input logic                           cl_switched_r,
    input logic       [CLUSTER_CFG_W-1:0] cl_active_r,
    input logic       [CLUSTER_CFG_W-1:0] cl_cfg
);

  logic [CLUSTER_CFG_W-1:0] cluster_new;

  assign cluster_new = {i_cfg.mult, i_cfg.calib.hodo_top_enable, i_cfg.calib.hodo_bottom_enable};

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Releases before C use the old configuration whole, and C and later the committed one
  a_mc_rel_before_commit :
  assert property (i_rel_valid && i_commit_pending && !frame_reached(
      i_rel_frame, i_commit_frame
  ) |-> rel_cfg == rel_active_r);

  a_mc_rel_from_commit :
  assert property (i_rel_valid && i_commit_pending && frame_reached(
      i_rel_frame, i_commit_frame
  ) |-> rel_cfg == i_cfg.calib);

  // Evaluated frames before C use the old configuration whole, and C and later the committed one
  a_mc_cl_before_commit :
  assert property (i_valid && i_commit_pending && !frame_reached(
      i_frame, i_commit_frame
  ) |-> !cl_switched_r && cl_cfg == cl_active_r);

  a_mc_cl_from_commit :
  assert property (i_valid && i_commit_pending && frame_reached(
      i_frame, i_commit_frame
  ) |-> cl_cfg == cluster_new);

  // Both sides have switched by the time the commit ends
  a_mc_switched :
  assert property ($fell(
      i_commit_pending
  ) |-> rel_active_r == $past(
      i_cfg.calib
  ) && cl_active_r == $past(
      cluster_new
  ));

endmodule

bind tct_mult_calib tct_commit_mc_sva u_commit_mc_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (i_cfg),
    .i_commit_pending(i_commit_pending),
    .i_commit_frame  (i_commit_frame),
    .i_rel_valid     (i_rel_valid),
    .i_rel_frame     (i_rel_frame),
    .i_valid         (i_valid),
    .i_frame         (i_frame),
    .rel_active_r    (rel_active_r),
    .rel_cfg         (rel_cfg),
    .cl_switched_r   (cl_switched_r),
    .cl_active_r     (cl_active_r),
    .cl_cfg          (cl_cfg)
);

// Hodoscope commit checks

module tct_commit_hodo_sva
  import tct_pkg::*;
#(
    localparam int MATCH_W = 2 * TILES * TILES,
    localparam int RANGE_W = NUM_TILES * 2 * COL_W
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input cfg_t                    i_cfg,
    input logic                    i_commit_pending,
    input frame_t                  i_commit_frame,
    input logic                    i_rel_valid,
    input frame_t                  i_rel_frame,
    input logic                    i_valid,
    input frame_t                  i_frame,
    input cfg_hodo_t               rel_active_r,
    input cfg_hodo_t               rel_cfg,
    input logic      [MATCH_W-1:0] match_shadow_r,
    input logic      [MATCH_W-1:0] match_active_r,
    input logic      [RANGE_W-1:0] range_shadow_r,
    input logic      [RANGE_W-1:0] range_active_r
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Releases before C use the old configuration whole, and C and later the committed one
  a_hodo_rel_before_commit :
  assert property (i_rel_valid && i_commit_pending && !frame_reached(
      i_rel_frame, i_commit_frame
  ) |-> rel_cfg == rel_active_r);

  a_hodo_rel_from_commit :
  assert property (i_rel_valid && i_commit_pending && frame_reached(
      i_rel_frame, i_commit_frame
  ) |-> rel_cfg == i_cfg.hodo);

  // Evaluated frames before C look up the old tables, and C and later the committed ones
  a_hodo_tbl_before_commit :
  assert property (i_valid && i_commit_pending && !frame_reached(
      i_frame, i_commit_frame
  ) |=> match_active_r == $past(
      match_active_r
  ) && range_active_r == $past(
      range_active_r
  ));

  a_hodo_tbl_from_commit :
  assert property (i_valid && i_commit_pending && frame_reached(
      i_frame, i_commit_frame
  ) |=> match_active_r == $past(
      match_shadow_r
  ) && range_active_r == $past(
      range_shadow_r
  ));

  // Both sides have switched by the time the commit ends
  a_hodo_switched :
  assert property ($fell(
      i_commit_pending
  ) |-> rel_active_r == $past(
      i_cfg.hodo
  ) && match_active_r == match_shadow_r && range_active_r == range_shadow_r);

endmodule

bind tct_hodo tct_commit_hodo_sva u_commit_hodo_sva (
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
    .match_shadow_r  (match_shadow_r),
    .match_active_r  (match_active_r),
    .range_shadow_r  (range_shadow_r),
    .range_active_r  (range_active_r)
);

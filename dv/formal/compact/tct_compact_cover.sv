// Compaction proof covers

module tct_compact_cover
  import tct_pkg::*;
(
    input logic                                         i_clk,
    input logic                                         started_r,
    input logic                                         out_valid,
    input logic                                         out_top,
    input logic     [MAX_CLUSTERS-1:0]                  cluster_valid,
    input cluster_t [MAX_CLUSTERS-1:0]                  cluster,
    input logic     [MAX_CLUSTERS-1:0][HALF_XTAL_W-1:0] position,
    input logic     [ HALF_XTAL_W-1:0]                  watch_pos,
    input logic                                         spill,
    input logic     [   COUNTER_W-1:0]                  excess,
    input logic     [   COUNTER_W-1:0]                  top_expected_r,
    input logic     [   COUNTER_W-1:0]                  bottom_expected_r,
    input logic     [   COUNTER_W-1:0]                  frames_expected_r
);

  logic [MAX_CLUSTERS-1:0] watched;

  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_slot
    assign watched[slot] = cluster_valid[slot] && position[slot] == watch_pos;
  end

  // A lone cluster, a full set of four, and a set that spills in each half
  c_one_cluster :
  cover property (@(posedge i_clk) started_r && out_valid && cluster_valid == 4'b0001);

  c_four_clusters :
  cover property (@(posedge i_clk) started_r && out_valid && (&cluster_valid) && !spill);

  c_spill_top :
  cover property (@(posedge i_clk) started_r && out_valid && out_top && spill
      && excess > COUNTER_W'(1));

  c_spill_bottom :
  cover property (@(posedge i_clk) started_r && out_valid && !out_top && spill);

  // The followed position leaves in the last slot with an alignment error
  c_watched_last :
  cover property (@(posedge i_clk) started_r && out_valid && watched[MAX_CLUSTERS-1]
      && cluster[MAX_CLUSTERS-1].align_err);

  // Overflow counts add up over several frames in both halves
  c_counts :
  cover property (@(posedge i_clk) started_r && top_expected_r > COUNTER_W'(2)
      && bottom_expected_r != '0 && frames_expected_r > COUNTER_W'(2));

endmodule

bind tct_compact_check tct_compact_cover u_cover (
    .i_clk            (i_clk),
    .started_r        (started_r),
    .out_valid        (out_valid),
    .out_top          (out_top),
    .cluster_valid    (cluster_valid),
    .cluster          (cluster),
    .position         (position),
    .watch_pos        (watch_pos),
    .spill            (spill),
    .excess           (excess),
    .top_expected_r   (top_expected_r),
    .bottom_expected_r(bottom_expected_r),
    .frames_expected_r(frames_expected_r)
);

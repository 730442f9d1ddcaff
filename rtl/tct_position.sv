// Cluster position

module tct_position
  import tct_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  frame_t                       i_frame,
    input  logic                         i_top,
    input  logic      [MAX_CLUSTERS-1:0] i_cluster_valid,
    input  cluster_t  [MAX_CLUSTERS-1:0] i_cluster,
    // Every unit takes the whole configuration, and the geometry sits in tables instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                         i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_commit_pending,
    input  frame_t                       i_commit_frame,
    input  logic                         i_tbl_we,
    input  logic      [ TBL_INDEX_W-1:0] i_tbl_addr,
    input  logic      [  APB_DATA_W-1:0] i_tbl_wdata,
    input  logic      [ TBL_INDEX_W-1:0] i_tbl_raddr,
    output logic      [  APB_DATA_W-1:0] o_tbl_rdata,
    output logic                         o_valid,
    output frame_t                       o_frame,
    output logic                         o_top,
    output logic      [MAX_CLUSTERS-1:0] o_cluster_valid,
    output cluster_t  [MAX_CLUSTERS-1:0] o_cluster,
    output position_t [MAX_CLUSTERS-1:0] o_position
);

  localparam int STREAM_W = FRAME_W + 1 + MAX_CLUSTERS * $bits(cluster_t);

  logic [MAX_CLUSTERS-1:0][2:0][GEO_W-1:0] col_pos;
  logic [MAX_CLUSTERS-1:0][2:0][GEO_W-1:0] row_pos;
  logic geometry_switch;

  logic [POSITION_LATENCY-1:0] valid_r;
  logic [POSITION_LATENCY-1:0][MAX_CLUSTERS-1:0] cluster_valid_r;

  // Look up the geometry
  tct_position_geometry u_geometry (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (i_valid),
      .i_frame         (i_frame),
      .i_cluster       (i_cluster),
      .i_commit_pending(i_commit_pending),
      .i_commit_frame  (i_commit_frame),
      .i_tbl_we        (i_tbl_we),
      .i_tbl_addr      (i_tbl_addr),
      .i_tbl_wdata     (i_tbl_wdata),
      .i_tbl_raddr     (i_tbl_raddr),
      .o_tbl_rdata     (o_tbl_rdata),
      .o_switch        (geometry_switch),
      .o_col_pos       (col_pos),
      .o_row_pos       (row_pos)
  );

  // Compute one cluster per lane
  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_lane
    tct_position_lane u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_energy  (i_cluster[slot].energy),
        .i_colsum  (i_cluster[slot].colsum),
        .i_rowsum  (i_cluster[slot].rowsum),
        .i_col_pos (col_pos[slot]),
        .i_row_pos (row_pos[slot]),
        .o_position(o_position[slot])
    );
  end

  // Carry the stream beside the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r         <= '0;
      cluster_valid_r <= '0;
    end else begin
      valid_r[0]         <= i_valid;
      cluster_valid_r[0] <= i_valid ? i_cluster_valid : '0;
      for (int stage = 1; stage < POSITION_LATENCY; stage++) begin
        valid_r[stage]         <= valid_r[stage-1];
        cluster_valid_r[stage] <= cluster_valid_r[stage-1];
      end
    end
  end

  tct_position_delay #(
      .WIDTH (STREAM_W),
      .STAGES(POSITION_LATENCY)
  ) u_stream_delay (
      .i_clk (i_clk),
      .i_data({i_frame, i_top, i_cluster}),
      .o_data({o_frame, o_top, o_cluster})
  );

  assign o_valid = valid_r[POSITION_LATENCY-1];
  assign o_cluster_valid = cluster_valid_r[POSITION_LATENCY-1];

`ifndef SYNTHESIS
  // Stage of the lanes that rounds the centroid
  localparam int CENTROID_STAGE = 10;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_bottom_follows_top :
  assert property (i_valid && i_top |=> i_valid && !i_top && (i_frame == $past(i_frame)));

  a_clusters_packed :
  assert property (i_valid |-> ((i_cluster_valid & (i_cluster_valid + 1'b1)) == '0));

  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_slot_check
    a_energy_nonzero :
    assert property (i_valid && i_cluster_valid[slot] |-> i_cluster[slot].energy != '0);

    a_line_sums_add_up :
    assert property (i_valid && i_cluster_valid[slot]
                     |-> (SUM_W'(i_cluster[slot].colsum[0]) + SUM_W'(i_cluster[slot].colsum[1])
                          + SUM_W'(i_cluster[slot].colsum[2]) == i_cluster[slot].energy)
                     && (SUM_W'(i_cluster[slot].rowsum[0]) + SUM_W'(i_cluster[slot].rowsum[1])
                         + SUM_W'(i_cluster[slot].rowsum[2]) == i_cluster[slot].energy));

    // The centroid and radius need no clamp, which these check on every valid cluster
    a_centroid_fits :
    assert property (valid_r[CENTROID_STAGE-2] && cluster_valid_r[CENTROID_STAGE-2][slot] |->
        g_lane[slot].u_lane.centroid_fits);

    a_radius_fits :
    assert property (valid_r[POSITION_LATENCY-2] && cluster_valid_r[POSITION_LATENCY-2][slot] |->
        g_lane[slot].u_lane.radius_fits);

    a_window_in_array :
    assert property (i_valid && i_cluster_valid[slot]
                     |-> int'(i_cluster[slot].col) < COLS && int'(i_cluster[slot].row) < ROWS);
  end

  a_switch_at_commit_frame :
  assert property (geometry_switch |-> i_valid && i_commit_pending);

  // The frame and half are checked after the whole pipeline, which only simulation pays for
  /* verilator lint_off TICKCOUNT */
  a_fixed_latency :
  assert property (i_valid |-> ##POSITION_LATENCY o_valid && (o_frame == $past(
      i_frame, POSITION_LATENCY
  )) && (o_top == $past(
      i_top, POSITION_LATENCY
  )));
  /* verilator lint_on TICKCOUNT */

  a_output_order :
  assert property (o_valid && o_top |=> o_valid && !o_top && (o_frame == $past(o_frame)));
`endif

endmodule

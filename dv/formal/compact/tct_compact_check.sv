// Compaction proof harness

module tct_compact_check
  import tct_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_valid,
    input frame_t                       i_frame,
    input logic                         i_top,
    input logic       [ HALF_XTALS-1:0] i_seed,
    input seed_data_t [ HALF_XTALS-1:0] i_data,
    input logic                         i_err,
    input logic                         i_mon_snapshot,
    input logic       [ APB_ADDR_W-1:0] i_mon_addr,
    input logic       [HALF_XTAL_W-1:0] i_watch_pos
);

  localparam int STAGES = 4;
  localparam int COUNT_W = HALF_XTAL_W + 1;

  logic                                           out_valid;
  frame_t                                         out_frame;
  logic                                           out_top;
  logic       [MAX_CLUSTERS-1:0]                  cluster_valid;
  cluster_t   [MAX_CLUSTERS-1:0]                  cluster;
  logic                                           overflow;
  logic                                           overflow_event;
  logic       [   COUNTER_W-1:0]                  mon_rdata;

  logic                                           started_r = 1'b0;
  logic       [ HALF_XTAL_W-1:0]                  watch_pos;

  logic       [      STAGES-1:0]                  valid_r;
  logic       [      STAGES-1:0]                  top_r;
  frame_t     [      STAGES-1:0]                  frame_r;
  logic       [      STAGES-1:0]                  err_r;
  logic       [      STAGES-1:0][ HALF_XTALS-1:0] seed_r;
  seed_data_t [      STAGES-1:0]                  watch_data_r;
  logic       [   COUNTER_W-1:0]                  bottom_expected_r;
  logic       [   COUNTER_W-1:0]                  top_expected_r;
  logic       [   COUNTER_W-1:0]                  frames_expected_r;

  logic       [  HALF_XTALS-1:0]                  seeds;
  logic       [     COUNT_W-1:0]                  seed_total;
  logic       [     COUNT_W-1:0]                  emitted;
  logic                                           spill;
  logic       [   COUNTER_W-1:0]                  excess;
  logic       [MAX_CLUSTERS-1:0][HALF_XTAL_W-1:0] position;
  logic       [MAX_CLUSTERS-1:0]                  slot_ok;
  logic       [MAX_CLUSTERS-1:0]                  data_ok;

  tct_compact u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (i_valid),
      .i_frame         (i_frame),
      .i_top           (i_top),
      .i_seed          (i_seed),
      .i_data          (i_data),
      .i_err           (i_err),
      .i_mon_snapshot  (i_mon_snapshot),
      .i_mon_clear     (1'b0),
      .i_mon_addr      (i_mon_addr),
      .o_valid         (out_valid),
      .o_frame         (out_frame),
      .o_top           (out_top),
      .o_cluster_valid (cluster_valid),
      .o_cluster       (cluster),
      .o_overflow      (overflow),
      .o_mon_rdata     (mon_rdata),
      .o_overflow_event(overflow_event)
  );

  // Reset in the first cycle only
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r == i_rst_n);

  // Pick one position to follow
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_pos <= i_watch_pos;
    end
  end

  // Delay every half-frame to the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
    top_r <= {top_r[STAGES-2:0], i_top};
    frame_r <= {frame_r[STAGES-2:0], i_frame};
    err_r <= {err_r[STAGES-2:0], i_err};
    seed_r <= {seed_r[STAGES-2:0], i_seed};
    watch_data_r <= {watch_data_r[STAGES-2:0], i_data[watch_pos]};
  end

  assign seeds = seed_r[STAGES-1];
  assign seed_total = COUNT_W'($countones(seeds));
  assign spill = seed_total > COUNT_W'(MAX_CLUSTERS);
  assign emitted = spill ? COUNT_W'(MAX_CLUSTERS) : seed_total;
  assign excess = spill ? COUNTER_W'(seed_total) - COUNTER_W'(MAX_CLUSTERS) : '0;

  // Place each cluster among the seeds of its half-frame
  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_slot
    logic [HALF_XTALS-1:0] below;

    assign position[slot] = HALF_XTAL_W'(cluster[slot].col * HALF_ROWS)
        + HALF_XTAL_W'(cluster[slot].row % HALF_ROWS);
    assign below = seeds & ((HALF_XTALS'(1) << position[slot]) - HALF_XTALS'(1));
    assign slot_ok[slot] = (cluster_valid[slot] == (emitted > COUNT_W'(slot)))
        && (!cluster_valid[slot] || (seeds[position[slot]]
        && ($countones(
        below
    ) == slot) && (cluster[slot].row >= ROW_W'(HALF_ROWS)) == out_top &&
        cluster[slot].frame == out_frame && cluster[slot].top == out_top &&
        cluster[slot].align_err == err_r[STAGES-1] && cluster[slot].overflow == spill));
    assign data_ok[slot] = !cluster_valid[slot] || (position[slot] != watch_pos)
        || ((cluster[slot].energy == watch_data_r[STAGES-1].energy)
        && (cluster[slot].nhits == watch_data_r[STAGES-1].nhits)
        && (cluster[slot].colsum == watch_data_r[STAGES-1].colsum)
        && (cluster[slot].rowsum == watch_data_r[STAGES-1].rowsum));
  end

  // Count the expected overflow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bottom_expected_r <= '0;
      top_expected_r <= '0;
      frames_expected_r <= '0;
    end else if (valid_r[STAGES-1]) begin
      bottom_expected_r <= bottom_expected_r + (top_r[STAGES-1] ? '0 : excess);
      top_expected_r <= top_expected_r + (top_r[STAGES-1] ? excess : '0);
      frames_expected_r <= frames_expected_r + COUNTER_W'(spill);
    end
  end

  // Each half-frame leaves after four cycles
  a_valid :
  assert property (@(posedge i_clk) !started_r || out_valid == valid_r[STAGES-1]);

  a_tag :
  assert property (@(posedge i_clk) !started_r || !out_valid
      || (out_top == top_r[STAGES-1] && out_frame == frame_r[STAGES-1]));

  // The first four seeds leave once each, in position order, with their own data
  a_clusters :
  assert property (@(posedge i_clk) !started_r || !out_valid || (&slot_ok));

  a_data :
  assert property (@(posedge i_clk) !started_r || !out_valid || (&data_ok));

  a_idle :
  assert property (@(posedge i_clk) !started_r || out_valid || (cluster_valid == '0 && !overflow));

  // Every further seed is counted in its half
  a_overflow_flag :
  assert property (@(posedge i_clk) !started_r || (overflow == (out_valid && spill)
      && overflow_event == overflow));

  a_overflow_count :
  assert property (@(posedge i_clk) !started_r || (
      u_dut.bottom_count_r == bottom_expected_r + ((out_valid && !out_top) ? excess : '0)
      && u_dut.top_count_r == top_expected_r + ((out_valid && out_top) ? excess : '0)
      && u_dut.frame_count_r == frames_expected_r + COUNTER_W'(out_valid && spill)));

endmodule

// Compaction checks

module tct_compact_sva
  import tct_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_valid,
    input logic     [  HALF_XTALS-1:0] i_seed,
    input logic                        i_mon_clear,
    input logic                        o_valid,
    input logic                        o_top,
    input logic     [MAX_CLUSTERS-1:0] o_cluster_valid,
    input cluster_t [MAX_CLUSTERS-1:0] o_cluster,
    input logic                        o_overflow,
    input logic     [   COUNTER_W-1:0] bottom_count_r,
    input logic     [   COUNTER_W-1:0] top_count_r
);

  localparam int STAGES = 4;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Check that the clusters are the first four seeds, once each and in order
  function automatic logic first_seeds(input logic [HALF_XTALS-1:0] seeds,
                                       input logic [MAX_CLUSTERS-1:0] valid,
                                       input cluster_t [MAX_CLUSTERS-1:0] clusters);
    int   total;
    int   position;
    logic ok;
    total = $countones(seeds);
    ok = 1'b1;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      ok &= valid[slot] == (slot < total);
      if (valid[slot]) begin
        position = clusters[slot].col * HALF_ROWS + clusters[slot].row % HALF_ROWS;
        ok &= seeds[position];
        ok &= $countones(seeds & ((HALF_XTALS'(1) << position) - HALF_XTALS'(1))) == slot;
      end
    end
    return ok;
  endfunction

  function automatic logic [COUNTER_W-1:0] excess(input logic [HALF_XTALS-1:0] seeds);
    return ($countones(seeds) > MAX_CLUSTERS) ? COUNTER_W'($countones(seeds) - MAX_CLUSTERS) : '0;
  endfunction

  // Delay the seed map to the output
  logic [STAGES-1:0][HALF_XTALS-1:0] seed_delayed;

  always_ff @(posedge i_clk) begin
    seed_delayed <= {seed_delayed[STAGES-2:0], i_seed};
  end

  // Evaluate the expected outcome beside the properties
  logic                 first_ok;
  logic                 overflow_now;
  logic [COUNTER_W-1:0] excess_now;
  logic                 mon_clear_q;
  logic [COUNTER_W-1:0] top_count_q;
  logic [COUNTER_W-1:0] bottom_count_q;

  assign first_ok = first_seeds(seed_delayed[STAGES-1], o_cluster_valid, o_cluster);
  assign overflow_now = $countones(seed_delayed[STAGES-1]) > MAX_CLUSTERS;
  assign excess_now = excess(seed_delayed[STAGES-1]);

  always_ff @(posedge i_clk) begin
    mon_clear_q    <= i_mon_clear;
    top_count_q    <= top_count_r;
    bottom_count_q <= bottom_count_r;
  end

  // Every seed is emitted once or counted as overflow
  a_seed_emitted :
  assert property (i_valid |-> ##STAGES o_valid && first_ok && o_overflow == overflow_now);

  a_overflow_counted :
  assert property (i_valid |-> ##STAGES (o_top
      ? top_count_r == (mon_clear_q ? '0 : top_count_q) + excess_now
      : bottom_count_r == (mon_clear_q ? '0 : bottom_count_q) + excess_now));

endmodule

bind tct_compact tct_compact_sva u_compact_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_valid        (i_valid),
    .i_seed         (i_seed),
    .i_mon_clear    (i_mon_clear),
    .o_valid        (o_valid),
    .o_top          (o_top),
    .o_cluster_valid(o_cluster_valid),
    .o_cluster      (o_cluster),
    .o_overflow     (o_overflow),
    .bottom_count_r (bottom_count_r),
    .top_count_r    (top_count_r)
);

// Threshold table as the singles unit reads it

module tct_pde_table_observe
  import tct_pkg::*;
#(
    localparam int THRESH_W = SUM_W + 1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_commit_pending,
    input  logic [             3:0][  COEF_W-1:0] i_coef,
    input  logic                                  i_switch,
    input  logic                                  i_use_pending,
    input  logic [MAX_CLUSTERS-1:0][   COL_W-1:0] i_col,
    output logic [MAX_CLUSTERS-1:0][THRESH_W-1:0] o_threshold,
    output logic                                  o_ready
);

  logic [MAX_CLUSTERS-1:0][THRESH_W-1:0] threshold;

  tct_pde_table u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_commit_pending(i_commit_pending),
      .i_coef          (i_coef),
      .i_switch        (i_switch),
      .i_use_pending   (i_use_pending),
      .i_col           (i_col),
      .o_threshold     (threshold),
      .o_ready         (o_ready)
  );

  // Pass the thresholds of columns inside the array. The singles unit fires and records only on
  // valid clusters, and the seed finder places every cluster inside the array.
  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      o_threshold[slot] = (i_col[slot] < COL_W'(COLS)) ? threshold[slot] : '0;
    end
  end

endmodule

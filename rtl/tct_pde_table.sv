// Singles threshold table

module tct_pde_table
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

  localparam int XPOW_W = 16;
  localparam int HALF_COEF_W = COEF_W / 2;
  localparam int SUM_OP_W = 50;
  localparam int LOW_W = 26;
  localparam int LOW_SUM_W = LOW_W + 3;
  localparam int HIGH_OP_W = SUM_OP_W - LOW_W;
  localparam int HIGH_SUM_W = HIGH_OP_W + 4;
  localparam int NUM_OPS = 7;
  localparam int FRAC_W = 16;
  localparam int CEIL_BIAS = (1 << FRAC_W) - 1;
  localparam int T_LOW_W = LOW_W - FRAC_W;
  localparam int T_HIGH_LIMIT = 1 << (SUM_W - T_LOW_W);
  localparam int PIPE_DEPTH = 5;
  localparam int INDEX_W = (COLS > 1) ? $clog2(COLS) : 1;

  typedef logic signed [XPOW_W-1:0] xpow_t;
  typedef logic [THRESH_W-1:0] thresh_t;

  logic                                          pending_r;
  logic                                          start;
  logic                                          issue_r;
  logic        [           COL_W-1:0]            col_r;
  logic        [      PIPE_DEPTH-1:0]            stage_valid_r;
  logic        [      PIPE_DEPTH-1:0][COL_W-1:0] stage_col_r;

  xpow_t                                         x1_nxt;
  xpow_t                                         s1_x1_r;
  xpow_t                                         s1_x2_r;
  xpow_t                                         s2_x1_r;
  xpow_t                                         s2_x2_r;
  xpow_t                                         s2_x3_r;
  xpow_t       [                 3:1]            xpow;

  logic signed [   2*HALF_COEF_W-1:0]            s3_high_prod_r  [    3:1];
  logic signed [     2*HALF_COEF_W:0]            s3_low_prod_r   [    3:1];
  logic signed [          COEF_W+1:0]            s3_c0_bias_r;

  logic signed [        SUM_OP_W-1:0]            operand         [NUM_OPS];
  logic        [       LOW_SUM_W-1:0]            low_sum;
  logic signed [      HIGH_SUM_W-1:0]            high_sum;
  logic                                          unused_low_bits;
  logic        [LOW_SUM_W-FRAC_W-1:0]            s4_low_r;
  logic signed [      HIGH_SUM_W-1:0]            s4_high_r;
  logic        [         T_LOW_W-1:0]            s5_t_low_r;
  logic signed [      HIGH_SUM_W-1:0]            s5_high_r;
  thresh_t                                       clamped;

  thresh_t                                       pending_tbl_r   [   COLS];
  thresh_t                                       active_tbl_r    [   COLS];

  // Start on a new commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= i_commit_pending;
    end
  end

  assign start = i_commit_pending && !pending_r;

  // Issue one column per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      col_r   <= '0;
    end else if (start) begin
      issue_r <= 1'b1;
      col_r   <= '0;
    end else if (issue_r) begin
      issue_r <= (col_r != COL_W'(COLS - 1));
      col_r   <= col_r + COL_W'(1);
    end
  end

  // Track columns through the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[PIPE_DEPTH-2:0], issue_r};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_col_r <= {stage_col_r[PIPE_DEPTH-2:0], col_r};
  end

  // Stage 1, X and its square
  assign x1_nxt = XPOW_W'(col_to_x(col_r));

  always_ff @(posedge i_clk) begin
    s1_x1_r <= x1_nxt;
    s1_x2_r <= x1_nxt * x1_nxt;
  end

  // Stage 2, cube
  always_ff @(posedge i_clk) begin
    s2_x1_r <= s1_x1_r;
    s2_x2_r <= s1_x2_r;
    s2_x3_r <= s1_x2_r * s1_x1_r;
  end

  assign xpow[1] = s2_x1_r;
  assign xpow[2] = s2_x2_r;
  assign xpow[3] = s2_x3_r;

  // Stage 3, split each coefficient into two 16-bit halves so that every product is one 16x16
  // multiply
  always_ff @(posedge i_clk) begin
    for (int power = 1; power <= 3; power++) begin
      s3_high_prod_r[power] <= $signed(i_coef[power][COEF_W-1:HALF_COEF_W]) * xpow[power];
      s3_low_prod_r[power]  <= $signed({1'b0, i_coef[power][HALF_COEF_W-1:0]}) * xpow[power];
    end
    s3_c0_bias_r <= (COEF_W + 2)'($signed(i_coef[0])) + (COEF_W + 2)'(CEIL_BIAS);
  end

  // Stage 4, sum the low and high operand slices apart to keep each adder short
  always_comb begin
    operand[0] = SUM_OP_W'(s3_c0_bias_r);
    for (int power = 1; power <= 3; power++) begin
      operand[2*power-1] = SUM_OP_W'(s3_high_prod_r[power]) <<< HALF_COEF_W;
      operand[2*power]   = SUM_OP_W'(s3_low_prod_r[power]);
    end
  end

  always_comb begin
    low_sum  = '0;
    high_sum = '0;
    for (int index = 0; index < NUM_OPS; index++) begin
      low_sum  = low_sum + LOW_SUM_W'(operand[index][LOW_W-1:0]);
      high_sum = high_sum + HIGH_SUM_W'($signed(operand[index][SUM_OP_W-1:LOW_W]));
    end
  end

  assign unused_low_bits = ^low_sum[FRAC_W-1:0];

  always_ff @(posedge i_clk) begin
    s4_low_r  <= low_sum[LOW_SUM_W-1:FRAC_W];
    s4_high_r <= high_sum;
  end

  // Stage 5, add the low carries
  always_ff @(posedge i_clk) begin
    s5_high_r  <= s4_high_r + $signed(HIGH_SUM_W'(s4_low_r[LOW_SUM_W-FRAC_W-1:T_LOW_W]));
    s5_t_low_r <= s4_low_r[T_LOW_W-1:0];
  end

  // Clamp to 0 .. 2^17 and write, where 2^17 never passes
  always_comb begin
    if (s5_high_r < 0) begin
      clamped = '0;
    end else if (s5_high_r >= HIGH_SUM_W'(T_HIGH_LIMIT)) begin
      clamped = thresh_t'(1 << SUM_W);
    end else begin
      clamped = {1'b0, s5_high_r[SUM_W-T_LOW_W-1:0], s5_t_low_r};
    end
  end

  // Tables reset to the threshold of all-zero coefficients
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int col = 0; col < COLS; col++) begin
        pending_tbl_r[col] <= '0;
        active_tbl_r[col]  <= '0;
      end
    end else begin
      if (stage_valid_r[PIPE_DEPTH-1]) begin
        pending_tbl_r[INDEX_W'(stage_col_r[PIPE_DEPTH-1])] <= clamped;
      end
      if (i_switch) begin
        active_tbl_r <= pending_tbl_r;
      end
    end
  end

  // Look up the thresholds, where a column beyond the array reads 0
  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      o_threshold[slot] = '0;
      for (int col = 0; col < COLS; col++) begin
        if (i_col[slot] == COL_W'(col)) begin
          o_threshold[slot] = i_use_pending ? pending_tbl_r[col] : active_tbl_r[col];
        end
      end
    end
  end

  assign o_ready = !issue_r && !start && (stage_valid_r == '0);

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_no_restart_while_busy :
  assert property (start |-> !issue_r && (stage_valid_r == '0));

  a_switch_after_rebuild :
  assert property (i_switch |-> o_ready);

  a_pending_read_when_ready :
  assert property (i_use_pending |-> o_ready);

  a_write_in_range :
  assert property (stage_valid_r[PIPE_DEPTH-1] |-> (stage_col_r[PIPE_DEPTH-1] < COL_W'(COLS)));

  a_rebuild_within_lead :
  assert property (start |-> ##[1:COLS+PIPE_DEPTH+1] o_ready);
`endif

endmodule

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

  localparam int FRAC_W = 16;
  localparam int CEIL_BIAS = (1 << FRAC_W) - 1;
  localparam int CHUNK_W = FRAC_W;
  localparam int SUM_OP_W = 3 * CHUNK_W;
  localparam int TOTAL_W = SUM_OP_W - FRAC_W;
  localparam int X_MAX = COLS - HALF_COLS;
  localparam int X1_W = $clog2(X_MAX + 1) + 1;
  localparam int X2_W = $clog2(X_MAX * X_MAX + 1);
  localparam int X3_W = $clog2(X_MAX * X_MAX * X_MAX + 1) + 1;
  localparam int X1_ROW = 2;
  localparam int X2_ROW = X1_ROW + X1_W;
  localparam int X3_ROW = X2_ROW + X2_W;
  localparam int NUM_ROWS = X3_ROW + X3_W;
  localparam int PIPE_DEPTH = 6;
  localparam int INDEX_W = (COLS > 1) ? $clog2(COLS) : 1;

  typedef logic [SUM_OP_W-1:0] row_t;
  typedef logic [NUM_ROWS-1:0][SUM_OP_W-1:0] rows_t;
  typedef logic [THRESH_W-1:0] thresh_t;

  typedef struct packed {
    logic signed [X3_W-1:0] x3;
    logic [X2_W-1:0]        x2;
    logic signed [X1_W-1:0] x1;
  } powers_t;

  typedef powers_t [(1 << INDEX_W)-1:0] power_table_t;

  logic                                 pending_r;
  logic                                 start;
  logic                                 issue_r;
  logic    [     COL_W-1:0]             col_r;
  logic    [PIPE_DEPTH-1:0]             stage_valid_r;
  logic    [PIPE_DEPTH-1:0][ COL_W-1:0] stage_col_r;
  logic    [           3:0][COEF_W-1:0] coef_r;

  thresh_t                              clamped;

  thresh_t                              pending_tbl_r [COLS];
  thresh_t                              active_tbl_r  [COLS];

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

  // Copy the coefficients so that no path runs from the shadow registers into the arithmetic
  always_ff @(posedge i_clk) begin
    if (start) begin
      coef_r <= i_coef;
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

  // Rows left after a number of compressor levels
  function automatic int rows_at_level(input int level);
    int rows;
    rows = NUM_ROWS;
    for (int step = 0; step < level; step++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int tree_levels();
    int levels;
    levels = 0;
    for (int level = 0; level < NUM_ROWS; level++) begin
      if (rows_at_level(level) > 2) begin
        levels = level + 1;
      end
    end
    return levels;
  endfunction

  // X, X^2 and X^3 of every column, padded with zeros to a power of two entries
  function automatic power_table_t power_table();
    power_table_t table_out;
    table_out = '0;
    for (int col = 0; col < COLS; col++) begin
      int x;
      x = int'(col_to_x(COL_W'(col)));
      table_out[col].x1 = X1_W'(x);
      table_out[col].x2 = X2_W'(x * x);
      table_out[col].x3 = X3_W'(x * x * x);
    end
    return table_out;
  endfunction

  // Sum of the constants that the sign handling of the rows leaves out, plus the ceiling bias
  function automatic row_t constant_row();
    longint total;
    total = longint'(CEIL_BIAS) - (longint'(1) << (COEF_W - 1));
    for (int bit_index = 0; bit_index < X1_W; bit_index++) begin
      total -= longint'(1) << (COEF_W - 1 + bit_index);
    end
    total += longint'(1) << (X1_W - 1);
    for (int bit_index = 0; bit_index < X2_W; bit_index++) begin
      total -= longint'(1) << (COEF_W - 1 + bit_index);
    end
    for (int bit_index = 0; bit_index < X3_W; bit_index++) begin
      total -= longint'(1) << (COEF_W - 1 + bit_index);
    end
    total += longint'(1) << (X3_W - 1);
    return row_t'(total);
  endfunction

  // Coefficient times one multiplier bit, read as unsigned with its top bit flipped. The row of
  // a sign bit holds the complement, whose missing +1 is in the constant row.
  function automatic row_t product_row(input logic [COEF_W-1:0] coef, input logic multiplier_bit,
                                       input logic negative, input int shift);
    logic [COEF_W-1:0] masked;
    logic [COEF_W-1:0] pattern;
    masked = coef & {COEF_W{multiplier_bit}};
    if (negative) begin
      pattern = {masked[COEF_W-1], ~masked[COEF_W-2:0]};
    end else begin
      pattern = {~masked[COEF_W-1], masked[COEF_W-2:0]};
    end
    return row_t'(pattern) << shift;
  endfunction

  // One level of 3:2 compressors, where rows past the count are zero
  function automatic rows_t compress(input rows_t rows, input int count);
    rows_t result;
    row_t  a;
    row_t  b;
    row_t  c;
    int    groups;
    result = '0;
    groups = count / 3;
    for (int group = 0; group < NUM_ROWS / 3; group++) begin
      if (group < groups) begin
        a = rows[3*group];
        b = rows[3*group+1];
        c = rows[3*group+2];
        result[2*group] = a ^ b ^ c;
        result[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
    end
    for (int extra = 0; extra < 2; extra++) begin
      if (extra < count - 3 * groups) begin
        result[2*groups+extra] = rows[3*groups+extra];
      end
    end
    return result;
  endfunction

  localparam int TREE_LEVELS = tree_levels();
  localparam int SPLIT_LEVEL = (TREE_LEVELS + 1) / 2;
  localparam int MID_ROWS = rows_at_level(SPLIT_LEVEL);
  localparam power_table_t POWERS = power_table();
  localparam row_t CONSTANT_ROW = constant_row();

  powers_t                               s1_powers_r;
  rows_t                                 rows;
  rows_t                                 first_tree;
  rows_t                                 second_tree;
  logic                                  unused_tree_bits;
  logic    [MID_ROWS-1:0][ SUM_OP_W-1:0] s2_tree_r;
  logic    [         1:0][ SUM_OP_W-1:0] s3_operand_r;
  logic    [   CHUNK_W:0]                low_total;
  logic                                  unused_low_bits;
  logic                                  s4_carry_r;
  logic    [         1:0][2*CHUNK_W-1:0] s4_operand_r;
  logic    [   CHUNK_W:0]                mid_total;
  logic                                  s5_carry_r;
  logic    [ CHUNK_W-1:0]                s5_mid_r;
  logic    [         1:0][  CHUNK_W-1:0] s5_operand_r;
  logic    [ CHUNK_W-1:0]                s6_mid_r;
  logic    [ CHUNK_W-1:0]                s6_high_r;
  logic    [ TOTAL_W-1:0]                total;

  // Stage 1, powers of X from a constant table
  always_ff @(posedge i_clk) begin
    s1_powers_r <= POWERS[INDEX_W'(col_r)];
  end

  // Stage 2, one row per multiplier bit, then the first half of the compressor tree
  always_comb begin
    rows = '0;
    rows[0] = product_row(coef_r[0], 1'b1, 1'b0, 0);
    rows[1] = CONSTANT_ROW;
    for (int bit_index = 0; bit_index < X1_W; bit_index++) begin
      rows[X1_ROW+bit_index] =
          product_row(coef_r[1], s1_powers_r.x1[bit_index], bit_index == X1_W - 1, bit_index);
    end
    for (int bit_index = 0; bit_index < X2_W; bit_index++) begin
      rows[X2_ROW+bit_index] = product_row(coef_r[2], s1_powers_r.x2[bit_index], 1'b0, bit_index);
    end
    for (int bit_index = 0; bit_index < X3_W; bit_index++) begin
      rows[X3_ROW+bit_index] =
          product_row(coef_r[3], s1_powers_r.x3[bit_index], bit_index == X3_W - 1, bit_index);
    end
  end

  always_comb begin
    first_tree = rows;
    for (int level = 0; level < SPLIT_LEVEL; level++) begin
      first_tree = compress(first_tree, rows_at_level(level));
    end
  end

  always_ff @(posedge i_clk) begin
    s2_tree_r <= first_tree[MID_ROWS-1:0];
  end

  // Stage 3, the rest of the tree down to two operands
  always_comb begin
    second_tree = rows_t'(s2_tree_r);
    for (int level = SPLIT_LEVEL; level < TREE_LEVELS; level++) begin
      second_tree = compress(second_tree, rows_at_level(level));
    end
  end

  assign unused_tree_bits = ^{first_tree[NUM_ROWS-1:MID_ROWS], second_tree[NUM_ROWS-1:2]};

  always_ff @(posedge i_clk) begin
    s3_operand_r <= second_tree[1:0];
  end

  // Stage 4, carry out of the fraction
  assign low_total = {1'b0, s3_operand_r[0][CHUNK_W-1:0]} + {1'b0, s3_operand_r[1][CHUNK_W-1:0]};
  assign unused_low_bits = ^low_total[CHUNK_W-1:0];

  always_ff @(posedge i_clk) begin
    s4_carry_r <= low_total[CHUNK_W];
    for (int index = 0; index < 2; index++) begin
      s4_operand_r[index] <= s3_operand_r[index][SUM_OP_W-1:CHUNK_W];
    end
  end

  // Stage 5, low half of the threshold
  assign mid_total = {1'b0, s4_operand_r[0][CHUNK_W-1:0]} + {1'b0, s4_operand_r[1][CHUNK_W-1:0]} +
      (CHUNK_W + 1)'(s4_carry_r);

  always_ff @(posedge i_clk) begin
    s5_carry_r <= mid_total[CHUNK_W];
    s5_mid_r   <= mid_total[CHUNK_W-1:0];
    for (int index = 0; index < 2; index++) begin
      s5_operand_r[index] <= s4_operand_r[index][2*CHUNK_W-1:CHUNK_W];
    end
  end

  // Stage 6, high half with the sign
  always_ff @(posedge i_clk) begin
    s6_high_r <= s5_operand_r[0] + s5_operand_r[1] + CHUNK_W'(s5_carry_r);
    s6_mid_r  <= s5_mid_r;
  end

  assign total = {s6_high_r, s6_mid_r};

  // Clamp to 0 .. 2^17, where 2^17 never passes
  always_comb begin
    if (total[TOTAL_W-1]) begin
      clamped = '0;
    end else if (|total[TOTAL_W-2:SUM_W]) begin
      clamped = thresh_t'(1 << SUM_W);
    end else begin
      clamped = {1'b0, total[SUM_W-1:0]};
    end
  end

`ifndef SYNTHESIS
  // Check that the worst |P(x)| plus the bias fits the signed sum
  localparam int POWER_SUM = 1 + X_MAX + X_MAX * X_MAX + X_MAX * X_MAX * X_MAX;
  localparam longint WORST_SUM =
      (longint'(1) << (COEF_W - 1)) * longint'(POWER_SUM) + longint'(CEIL_BIAS);

  if (WORST_SUM >= (longint'(1) << (SUM_OP_W - 1))) begin : g_sum_too_narrow
    $error("tct_pde_table: SUM_OP_W is too narrow for the coefficient and column range");
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_no_restart_while_busy :
  assert property (start |-> !issue_r && (stage_valid_r == '0));

  a_switch_after_rebuild :
  assert property (i_switch |-> o_ready);

  a_pending_read_when_ready :
  assert property (i_use_pending |-> o_ready);

  a_write_in_range :
  assert property (stage_valid_r[PIPE_DEPTH-1] |-> (stage_col_r[PIPE_DEPTH-1] < COL_W'(COLS)));

  a_rebuild_within_lead :
  assert property (start |-> ##[1:COLS+PIPE_DEPTH+1] o_ready);

  a_coef_copy_held :
  assert property (pending_r && i_commit_pending |-> (coef_r == i_coef));
`endif

endmodule

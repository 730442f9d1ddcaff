// Position of one cluster

module tct_position_lane
  import tct_pkg::*;
  import tct_position_rom_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  sum_t                        i_energy,
    input  logic      [2:0][LINE_W-1:0] i_colsum,
    input  logic      [2:0][LINE_W-1:0] i_rowsum,
    input  logic      [2:0][ GEO_W-1:0] i_col_pos,
    input  logic      [2:0][ GEO_W-1:0] i_row_pos,
    output position_t                   o_position
);

  // Cut one operand of each multiplier into 8-bit digits, so a stage holds one product
  localparam int DIGIT_W = 8;
  localparam int LINE_DIGITS = (LINE_W + DIGIT_W - 1) / DIGIT_W;
  localparam int RECIP_DIGITS = (RECIP_W + DIGIT_W - 1) / DIGIT_W;
  localparam int LINE_PART_W = DIGIT_W + GEO_W;
  localparam int GUARD = 8;
  localparam int QUOTIENT_W = GEO_W + GUARD + 1;
  localparam int CENTROID_SHIFT = GEO_FRAC + GUARD + RECIP_W - XY_FRAC;
  localparam int CENTROID_FULL_W = QUOTIENT_W + RECIP_W;
  localparam int CENTROID_PART_W = QUOTIENT_W + DIGIT_W;
  localparam int GAIN_DIGIT_W = 5;
  localparam int GAIN_DIGITS = (ROTATION_GAIN_W + GAIN_DIGIT_W - 1) / GAIN_DIGIT_W;
  localparam int GAIN_PART_W = RECIP_W + GAIN_DIGIT_W;
  localparam int GAIN_PRODUCT_W = RECIP_W + ROTATION_GAIN_W;
  localparam int RADIUS_DIGIT_W = 6;
  localparam int RADIUS_DIGITS = (RECIP_W + RADIUS_DIGIT_W - 1) / RADIUS_DIGIT_W;
  localparam int RADIUS_FULL_W = CORDIC_MAG_W + RECIP_W;
  localparam int RADIUS_PART_W = CORDIC_MAG_W + RADIUS_DIGIT_W;
  localparam int RADIUS_SHIFT_W = 7;
  localparam int RADIUS_BASE_SHIFT = RECIP_W + (CORDIC_W - 3) - (XY_FRAC - GEO_FRAC);
  localparam int GAIN_STAGES = 12;
  localparam int SHIFT_STAGES = 20;
  localparam int SUM_STAGES = 22;
  localparam int CENTROID_STAGES = 15;

  typedef logic signed [LINE_PART_W-1:0] line_part_t;
  typedef logic signed [SXY_W-1:0] sxy_t;
  typedef logic signed [QUOTIENT_W-1:0] quotient_t;
  typedef logic signed [CENTROID_PART_W-1:0] centroid_part_t;
  typedef logic signed [XY_W-1:0] xy_t;

  logic [RECIP_EXP_W-1:0] exponent;
  logic [RECIP_W-1:0] recip;
  logic [SXY_LENGTH_W-1:0] length;
  logic [CORDIC_MAG_W-1:0] magnitude;
  logic signed [ANGLE_W-1:0] angle;

  logic [2:0][LINE_W-1:0] s1_colsum_r;
  logic [2:0][LINE_W-1:0] s1_rowsum_r;
  line_part_t s2_col_part_r[3][LINE_DIGITS];
  line_part_t s2_row_part_r[3][LINE_DIGITS];
  logic [RECIP_EXP_W-1:0] s2_exponent_r;
  sxy_t s3_sx_r;
  sxy_t s3_sy_r;
  logic [RECIP_EXP_W-1:0] s3_exponent_r;
  quotient_t s4_qx_r;
  quotient_t s4_qy_r;
  logic [RECIP_EXP_W-1:0] s4_exponent_r;
  logic [RADIUS_SHIFT_W-1:0] s5_shift_r;
  quotient_t s5_qx_r;
  quotient_t s5_qy_r;
  quotient_t s6_qx_r;
  quotient_t s6_qy_r;
  quotient_t s7_qx_r;
  quotient_t s7_qy_r;
  quotient_t s8_qx_r;
  quotient_t s8_qy_r;
  logic [RECIP_W-1:0] s8_recip_r;
  centroid_part_t s9_x_part_r[RECIP_DIGITS];
  centroid_part_t s9_y_part_r[RECIP_DIGITS];
  logic [GAIN_PART_W-1:0] s9_gain_part_r[GAIN_DIGITS];
  logic [GAIN_PRODUCT_W-1:0] s10_gain_pair_r[2];
  xy_t s10_x_r;
  xy_t s10_y_r;
  logic [RECIP_W-1:0] s11_gain_r;
  logic [RADIUS_PART_W-1:0] s24_radius_part_r[RADIUS_DIGITS];
  logic [RADIUS_FULL_W-1:0] s25_radius_r;

  logic [RECIP_DIGITS*DIGIT_W-1:0] recip_digits;
  logic [GAIN_DIGITS*GAIN_DIGIT_W-1:0] rotation_digits;
  logic [RADIUS_DIGITS*RADIUS_DIGIT_W-1:0] gain_digits;
  sxy_t s3_sx_nxt;
  sxy_t s3_sy_nxt;
  logic signed [CENTROID_FULL_W-1:0] x_full;
  logic signed [CENTROID_FULL_W-1:0] y_full;
  logic signed [CENTROID_FULL_W-1:0] x_rounded;
  logic signed [CENTROID_FULL_W-1:0] y_rounded;
  logic [RADIUS_FULL_W-1:0] radius_rounded;
  logic [GAIN_PRODUCT_W-1:0] gain_full;
  logic [RADIUS_FULL_W-1:0] radius_full;
  logic [RADIUS_FULL_W-1:0] radius_scaled;

  logic [RECIP_W-1:0] gain_delayed;
  logic [RADIUS_SHIFT_W-1:0] shift_delayed;
  sxy_t sx_delayed;
  sxy_t sy_delayed;
  xy_t x_delayed;
  xy_t y_delayed;
  logic signed [ANGLE_W-1:0] angle_delayed;

  // Shift a sum by the guard bits less the exponent
  function automatic quotient_t scale_sum(input sxy_t sum, input logic [RECIP_EXP_W-1:0] shift);
    logic signed [SXY_W+GUARD-1:0] widened;
    widened = (SXY_W + GUARD)'(sum) <<< GUARD;
    widened = widened >>> shift;
    return widened[QUOTIENT_W-1:0];
  endfunction

  // Take a digit of a line sum as a non-negative signed operand
  function automatic logic signed [DIGIT_W:0] line_digit(input logic [LINE_W-1:0] value,
                                                         input int digit);
    logic [LINE_DIGITS*DIGIT_W-1:0] padded;
    padded = (LINE_DIGITS * DIGIT_W)'(value);
    return $signed({1'b0, padded[digit*DIGIT_W+:DIGIT_W]});
  endfunction

  // Take the reciprocal of the energy
  tct_position_recip u_recip (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_energy  (i_energy),
      .o_exponent(exponent),
      .o_recip   (recip)
  );

  // Stage 1, register the line sums beside the table lookup
  always_ff @(posedge i_clk) begin
    s1_colsum_r <= i_colsum;
    s1_rowsum_r <= i_rowsum;
  end

  // Stage 2, multiply the line sum digits by the positions
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 3; k++) begin
      for (int digit = 0; digit < LINE_DIGITS; digit++) begin
        s2_col_part_r[k][digit] <= line_digit(s1_colsum_r[k], digit) * $signed(i_col_pos[k]);
        s2_row_part_r[k][digit] <= line_digit(s1_rowsum_r[k], digit) * $signed(i_row_pos[k]);
      end
    end
    s2_exponent_r <= exponent;
  end

  // Stage 3, add up the weighted sums
  always_comb begin
    sxy_t sx;
    sxy_t sy;
    sx = '0;
    sy = '0;
    for (int k = 0; k < 3; k++) begin
      for (int digit = 0; digit < LINE_DIGITS; digit++) begin
        sx = sx + (sxy_t'(s2_col_part_r[k][digit]) <<< (digit * DIGIT_W));
        sy = sy + (sxy_t'(s2_row_part_r[k][digit]) <<< (digit * DIGIT_W));
      end
    end
    s3_sx_nxt = sx;
    s3_sy_nxt = sy;
  end

  always_ff @(posedge i_clk) begin
    s3_sx_r       <= s3_sx_nxt;
    s3_sy_r       <= s3_sy_nxt;
    s3_exponent_r <= s2_exponent_r;
  end

  // Rotate the sums
  tct_position_cordic u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sx       (s3_sx_r),
      .i_sy       (s3_sy_r),
      .o_length   (length),
      .o_magnitude(magnitude),
      .o_angle    (angle)
  );

  // Stage 4, scale the sums to the reciprocal exponent
  always_ff @(posedge i_clk) begin
    s4_qx_r       <= scale_sum(s3_sx_r, s3_exponent_r);
    s4_qy_r       <= scale_sum(s3_sy_r, s3_exponent_r);
    s4_exponent_r <= s3_exponent_r;
  end

  // Stages 5 to 7, form the radius shift and wait for the reciprocal
  always_ff @(posedge i_clk) begin
    s5_shift_r <= RADIUS_SHIFT_W'(RADIUS_BASE_SHIFT) + RADIUS_SHIFT_W'(s4_exponent_r)
        - RADIUS_SHIFT_W'(length);
    s5_qx_r <= s4_qx_r;
    s5_qy_r <= s4_qy_r;
    s6_qx_r <= s5_qx_r;
    s6_qy_r <= s5_qy_r;
    s7_qx_r <= s6_qx_r;
    s7_qy_r <= s6_qy_r;
  end

  // Stage 8, register the reciprocal, which fans out to every product below
  always_ff @(posedge i_clk) begin
    s8_recip_r <= recip;
    s8_qx_r    <= s7_qx_r;
    s8_qy_r    <= s7_qy_r;
  end

  // Stage 9, form the partial products of the centroid and of the gain
  assign recip_digits = (RECIP_DIGITS * DIGIT_W)'(s8_recip_r);
  assign rotation_digits = (GAIN_DIGITS * GAIN_DIGIT_W)'(ROTATION_GAIN);

  always_ff @(posedge i_clk) begin
    for (int digit = 0; digit < RECIP_DIGITS; digit++) begin
      s9_x_part_r[digit] <= s8_qx_r * $signed({1'b0, recip_digits[digit*DIGIT_W+:DIGIT_W]});
      s9_y_part_r[digit] <= s8_qy_r * $signed({1'b0, recip_digits[digit*DIGIT_W+:DIGIT_W]});
    end
    for (int digit = 0; digit < GAIN_DIGITS; digit++) begin
      s9_gain_part_r[digit] <= GAIN_PART_W'(s8_recip_r)
          * GAIN_PART_W'(rotation_digits[digit*GAIN_DIGIT_W+:GAIN_DIGIT_W]);
    end
  end

  // Stage 10, add the partial products and round the centroid, and add the gain parts in pairs
  always_comb begin
    x_full = CENTROID_FULL_W'(1 << (CENTROID_SHIFT - 1));
    y_full = CENTROID_FULL_W'(1 << (CENTROID_SHIFT - 1));
    for (int digit = 0; digit < RECIP_DIGITS; digit++) begin
      x_full = x_full + (CENTROID_FULL_W'(s9_x_part_r[digit]) <<< (digit * DIGIT_W));
      y_full = y_full + (CENTROID_FULL_W'(s9_y_part_r[digit]) <<< (digit * DIGIT_W));
    end
  end

  assign x_rounded = x_full >>> CENTROID_SHIFT;
  assign y_rounded = y_full >>> CENTROID_SHIFT;

  // A valid cluster's centroid is a weighted mean of table positions and the reciprocal never
  // exceeds 1/E, so the rounded value always fits the field and needs no clamp.
  always_ff @(posedge i_clk) begin
    s10_x_r <= xy_t'(x_rounded);
    s10_y_r <= xy_t'(y_rounded);
    for (int pair = 0; pair < 2; pair++) begin
      s10_gain_pair_r[pair] <= (GAIN_PRODUCT_W'(s9_gain_part_r[2*pair]) << (2 * pair * GAIN_DIGIT_W))
          + (GAIN_PRODUCT_W'(s9_gain_part_r[2*pair+1]) << ((2 * pair + 1) * GAIN_DIGIT_W));
    end
  end

  // Stage 11, finish the gain
  assign gain_full = s10_gain_pair_r[0] + s10_gain_pair_r[1];

  always_ff @(posedge i_clk) begin
    s11_gain_r <= RECIP_W'(gain_full >> ROTATION_GAIN_FRAC);
  end

  // Hold the early results until the rotation ends
  tct_position_delay #(
      .WIDTH (RECIP_W),
      .STAGES(GAIN_STAGES)
  ) u_gain_delay (
      .i_clk (i_clk),
      .i_data(s11_gain_r),
      .o_data(gain_delayed)
  );

  tct_position_delay #(
      .WIDTH (RADIUS_SHIFT_W),
      .STAGES(SHIFT_STAGES)
  ) u_shift_delay (
      .i_clk (i_clk),
      .i_data(s5_shift_r),
      .o_data(shift_delayed)
  );

  tct_position_delay #(
      .WIDTH (2 * SXY_W),
      .STAGES(SUM_STAGES)
  ) u_sum_delay (
      .i_clk (i_clk),
      .i_data({s3_sx_r, s3_sy_r}),
      .o_data({sx_delayed, sy_delayed})
  );

  tct_position_delay #(
      .WIDTH (2 * XY_W),
      .STAGES(CENTROID_STAGES)
  ) u_centroid_delay (
      .i_clk (i_clk),
      .i_data({s10_x_r, s10_y_r}),
      .o_data({x_delayed, y_delayed})
  );

  tct_position_delay #(
      .WIDTH (ANGLE_W),
      .STAGES(1)
  ) u_angle_delay (
      .i_clk (i_clk),
      .i_data(angle),
      .o_data(angle_delayed)
  );

  // Stage 24, form the partial products of the radius
  assign gain_digits = (RADIUS_DIGITS * RADIUS_DIGIT_W)'(gain_delayed);

  always_ff @(posedge i_clk) begin
    for (int digit = 0; digit < RADIUS_DIGITS; digit++) begin
      s24_radius_part_r[digit] <= RADIUS_PART_W'(magnitude)
          * RADIUS_PART_W'(gain_digits[digit*RADIUS_DIGIT_W+:RADIUS_DIGIT_W]);
    end
  end

  // Stage 25, add them
  always_comb begin
    radius_full = '0;
    for (int digit = 0; digit < RADIUS_DIGITS; digit++) begin
      radius_full = radius_full
          + (RADIUS_FULL_W'(s24_radius_part_r[digit]) << (digit * RADIUS_DIGIT_W));
    end
  end

  always_ff @(posedge i_clk) begin
    s25_radius_r <= radius_full;
  end

  // Stage 26, scale and round the radius, then register the position. The radius stays below
  // 2,897 mm for any table contents, so it needs no clamp either.
  assign radius_scaled  = s25_radius_r >> (shift_delayed - 1'b1);
  assign radius_rounded = (radius_scaled + 1'b1) >> 1;

  always_ff @(posedge i_clk) begin
    o_position.sx     <= sx_delayed;
    o_position.sy     <= sy_delayed;
    o_position.x      <= x_delayed;
    o_position.y      <= y_delayed;
    o_position.angle  <= angle_delayed;
    o_position.radius <= RADIUS_W'(radius_rounded);
  end

`ifndef SYNTHESIS
  // The bits above each field are read only here, by the fit checks of the unit
  logic centroid_fits;
  logic radius_fits;

  assign centroid_fits = ((&x_rounded[CENTROID_FULL_W-1:XY_W-1]) || !(|x_rounded[CENTROID_FULL_W-1:XY_W-1]))
      && ((&y_rounded[CENTROID_FULL_W-1:XY_W-1]) || !(|y_rounded[CENTROID_FULL_W-1:XY_W-1]));
  assign radius_fits = !(|radius_rounded[RADIUS_FULL_W-1:RADIUS_W]);
`endif

endmodule

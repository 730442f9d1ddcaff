// Calibration operand split

module tct_calib_split (
    input  logic signed [47:0] i_diff,
    input  logic signed [47:0] i_gain,
    output logic signed [47:0] o_diff_low,
    output logic signed [47:0] o_diff_high,
    output logic signed [47:0] o_gain_low,
    output logic signed [47:0] o_gain_high
);

  localparam int WIDE_W = 48;
  localparam int DIFF_LOW_W = 12;
  localparam int GAIN_LOW_W = 8;

  // Split the difference at bit 12, keeping the upper half signed
  assign o_diff_low  = i_diff & ((WIDE_W'(1) <<< DIFF_LOW_W) - 1);
  assign o_diff_high = i_diff >>> DIFF_LOW_W;

  // Split the gain into its two bytes
  assign o_gain_low  = i_gain % (WIDE_W'(1) << GAIN_LOW_W);
  assign o_gain_high = i_gain / (WIDE_W'(1) << GAIN_LOW_W);

endmodule

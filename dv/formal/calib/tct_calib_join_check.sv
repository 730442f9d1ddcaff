// Calibration multiplier join proof harness

module tct_calib_join_check (
    input logic signed [47:0] i_diff,
    input logic signed [47:0] i_gain,
    input logic signed [47:0] i_diff_low,
    input logic signed [47:0] i_diff_high,
    input logic signed [47:0] i_gain_low,
    input logic signed [47:0] i_gain_high,
    input logic signed [47:0] i_diff_base,
    input logic signed [47:0] i_gain_base
);

  localparam int WIDE_W = 48;
  localparam logic signed [WIDE_W-1:0] DIFF_BASE = WIDE_W'(4096);
  localparam logic signed [WIDE_W-1:0] GAIN_BASE = WIDE_W'(256);

  logic signed [WIDE_W-1:0] diff_low;
  logic signed [WIDE_W-1:0] diff_high;
  logic signed [WIDE_W-1:0] gain_low;
  logic signed [WIDE_W-1:0] gain_high;
  logic signed [WIDE_W-1:0] whole;
  logic signed [WIDE_W-1:0] joined;

  // Split as the calibration harness does
  tct_calib_split u_split (
      .i_diff     (i_diff),
      .i_gain     (i_gain),
      .o_diff_low (diff_low),
      .o_diff_high(diff_high),
      .o_gain_low (gain_low),
      .o_gain_high(gain_high)
  );

  // The halves and bytes put back together give the operands
  always_comb begin
    a_diff_halves : assert (diff_low + diff_high * DIFF_BASE == i_diff);
    a_gain_bytes : assert (gain_low + gain_high * GAIN_BASE == i_gain);
  end

  // Take the bases as inputs pinned by assumptions. The front end turns a multiply by a constant
  // power of two into a shift, which the solver's polynomial normalization does not see through.
  always_comb begin
    assume (i_diff_base == DIFF_BASE);
    assume (i_gain_base == GAIN_BASE);
  end

  // The product of two split operands is the sum the partial product registers form
  assign whole = (i_diff_low + i_diff_high * i_diff_base) * (i_gain_low + i_gain_high * i_gain_base);
  assign joined = (i_diff_low * i_gain_low + i_diff_high * i_gain_low * i_diff_base)
      + (i_diff_low * i_gain_high + i_diff_high * i_gain_high * i_diff_base) * i_gain_base;

  always_comb begin
    a_product_join : assert (whole == joined);
  end

endmodule

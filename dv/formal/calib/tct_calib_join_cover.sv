// Calibration join covers

module tct_calib_join_cover (
    input logic signed [47:0] i_diff,
    input logic signed [47:0] i_gain,
    input logic signed [47:0] diff_high,
    input logic signed [47:0] gain_high,
    input logic signed [47:0] i_diff_high,
    input logic signed [47:0] i_gain_high,
    input logic signed [47:0] whole
);

  // Split operands with a negative high half, and a nonzero product of four nonzero parts
  always_comb begin
    c_negative_difference : cover (i_diff < 0 && diff_high < 0 && i_gain > 0 && gain_high != '0);
    c_product : cover (whole != '0 && i_diff_high < 0 && i_gain_high != '0);
  end

endmodule

bind tct_calib_join_check tct_calib_join_cover u_cover (
    .i_diff     (i_diff),
    .i_gain     (i_gain),
    .diff_high  (diff_high),
    .gain_high  (gain_high),
    .i_diff_high(i_diff_high),
    .i_gain_high(i_gain_high),
    .whole      (whole)
);

// Calibration proof covers

module tct_calib_cover
  import tct_pkg::*;
(
    input logic               i_clk,
    input logic        [ 6:0] filled_r,
    input logic signed [47:0] stage_diff,
    input logic signed [47:0] stage_diff_high,
    input logic signed [47:0] stage_gain_high,
    input logic signed [47:0] floor_quotient,
    input logic signed [47:0] remainder,
    input logic signed [47:0] nearest
);

  localparam int WIDE_W = 48;
  localparam int ROUND_DELAY = 3;
  localparam logic signed [WIDE_W-1:0] HALF = WIDE_W'(1) <<< (CAL_FRAC - 1);
  localparam logic signed [WIDE_W-1:0] LIMIT = (WIDE_W'(1) <<< E_W) - WIDE_W'(1);

  // Name the kinds of rounding
  localparam int TIE_EVEN = 0;
  localparam int TIE_ODD = 1;
  localparam int ROUND_UP = 2;
  localparam int CLAMP_LOW = 3;
  localparam int CLAMP_HIGH = 4;
  localparam int KINDS = 5;

  logic [KINDS-1:0] kind;
  logic [ROUND_DELAY-1:0][KINDS-1:0] kind_r;

  // Classify the value in the partial product registers
  assign kind[TIE_EVEN] = remainder == HALF && !floor_quotient[0] && nearest >= WIDE_W'(1)
      && nearest <= LIMIT;
  assign kind[TIE_ODD] = remainder == HALF && floor_quotient[0] && nearest >= WIDE_W'(1)
      && nearest <= LIMIT;
  assign kind[ROUND_UP] = remainder > HALF && nearest >= WIDE_W'(1) && nearest <= LIMIT;
  assign kind[CLAMP_LOW] = nearest < WIDE_W'(1);
  assign kind[CLAMP_HIGH] = nearest > LIMIT;

  // Carry the kind to the compared energy
  always_ff @(posedge i_clk) begin
    kind_r <= {kind_r[ROUND_DELAY-2:0], kind};
  end

  // A negative difference, and a signed high half times a high gain byte
  c_negative_difference :
  cover property (@(posedge i_clk) filled_r[1] && stage_diff < 0);

  c_high_products :
  cover property (@(posedge i_clk) filled_r[1] && stage_diff_high < 0 && stage_gain_high != '0);

  // Ties to even rounded down and up, a plain round up and both clamps reach the checked energy
  for (genvar index = 0; index < KINDS; index++) begin : g_kind
    c_rounding :
    cover property (@(posedge i_clk) filled_r[6] && kind_r[ROUND_DELAY-1][index]);
  end

endmodule

bind tct_calib_check tct_calib_cover u_cover (
    .i_clk          (i_clk),
    .filled_r       (filled_r),
    .stage_diff     (stage_diff),
    .stage_diff_high(stage_diff_high),
    .stage_gain_high(stage_gain_high),
    .floor_quotient (u_round.floor_quotient),
    .remainder      (u_round.remainder),
    .nearest        (u_round.nearest)
);

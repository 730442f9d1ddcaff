// Hit calibration

module tct_calib
  import tct_pkg::*;
(
    input  logic                  i_clk,
    input  logic    [  RAW_W-1:0] i_raw,
    input  logic    [  PED_W-1:0] i_pedestal,
    input  logic    [ GAIN_W-1:0] i_gain,
    input  logic    [NSAMP_W-1:0] i_nsamples,
    output energy_t               o_energy
);

  // Size every step exactly
  localparam int RAW_SCALED_W = RAW_W + PED_FRAC;
  localparam int PED_SUM_W = PED_W + NSAMP_W;
  localparam int DIFF_W = ((RAW_SCALED_W > PED_SUM_W) ? RAW_SCALED_W : PED_SUM_W) + 1;
  localparam int GAIN_LOW_W = 8;
  localparam int GAIN_HIGH_W = GAIN_W - GAIN_LOW_W;
  localparam int PART_LOW_W = DIFF_W + GAIN_LOW_W + 1;
  localparam int PART_HIGH_W = DIFF_W + GAIN_HIGH_W + 1;
  localparam int PRODUCT_W = DIFF_W + GAIN_W;
  localparam int QUOTIENT_W = PRODUCT_W - CAL_FRAC;
  localparam logic [E_W-1:0] ENERGY_MIN = E_W'(1);
  localparam logic [E_W-1:0] ENERGY_MAX = {E_W{1'b1}};

  logic        [  PED_SUM_W-1:0] pedestal_sum;
  logic signed [     DIFF_W-1:0] diff_r;
  logic        [     GAIN_W-1:0] gain_r;
  logic signed [ PART_LOW_W-1:0] part_low_r;
  logic signed [PART_HIGH_W-1:0] part_high_r;
  logic signed [  PRODUCT_W-1:0] product;
  logic signed [ QUOTIENT_W-1:0] quotient;
  logic                          round_up;
  logic                          negative;
  logic                          saturated;
  logic                          negative_r;
  logic                          saturated_r;
  logic        [        E_W-1:0] quotient_low_r;
  logic                          round_up_r;
  logic        [        E_W-1:0] rounded;
  energy_t                       energy_r;

  // Subtract the pedestal sum
  assign pedestal_sum = PED_SUM_W'(i_pedestal) * PED_SUM_W'(i_nsamples);

  always_ff @(posedge i_clk) begin
    diff_r <= $signed(DIFF_W'({i_raw, PED_FRAC'(0)})) - $signed(DIFF_W'(pedestal_sum));
    gain_r <= i_gain;
  end

  // Multiply by each gain byte
  always_ff @(posedge i_clk) begin
    part_low_r  <= diff_r * $signed({1'b0, gain_r[GAIN_LOW_W-1:0]});
    part_high_r <= diff_r * $signed({1'b0, gain_r[GAIN_W-1:GAIN_LOW_W]});
  end

  // Add the partial products and decide the rounding
  assign product   = PRODUCT_W'(part_low_r) + (PRODUCT_W'(part_high_r) <<< GAIN_LOW_W);
  assign quotient  = product[PRODUCT_W-1:CAL_FRAC];
  assign round_up  = product[CAL_FRAC-1] && ((product[CAL_FRAC-2:0] != '0) || quotient[0]);
  assign negative  = quotient < 0;
  assign saturated = quotient >= $signed(QUOTIENT_W'(ENERGY_MAX));

  always_ff @(posedge i_clk) begin
    negative_r <= negative;
    saturated_r <= saturated;
    quotient_low_r <= quotient[E_W-1:0];
    round_up_r <= round_up;
  end

  // Round and clamp
  assign rounded = quotient_low_r + E_W'(round_up_r);

  always_ff @(posedge i_clk) begin
    if (negative_r) begin
      energy_r <= ENERGY_MIN;
    end else if (saturated_r) begin
      energy_r <= ENERGY_MAX;
    end else if (rounded == '0) begin
      energy_r <= ENERGY_MIN;
    end else begin
      energy_r <= rounded;
    end
  end

  assign o_energy = energy_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // The result is never zero, because energy 0 means no hit
  a_energy_nonzero :
  assert property (!$isunknown({negative_r, saturated_r, rounded}) |=> energy_r != '0);

  // Below saturation the quotient fits the energy field
  a_quotient_fits :
  assert property (!$isunknown(
      {negative_r, saturated_r}
  ) && !negative_r && !saturated_r |-> quotient_low_r != ENERGY_MAX);
`endif

endmodule

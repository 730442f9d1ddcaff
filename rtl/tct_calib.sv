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
  localparam int DIFF_LOW_W = DIFF_W / 2;
  localparam int DIFF_HIGH_W = DIFF_W - DIFF_LOW_W;
  localparam int GAIN_LOW_W = 8;
  localparam int GAIN_HIGH_W = GAIN_W - GAIN_LOW_W;
  localparam int LOW_LOW_W = DIFF_LOW_W + GAIN_LOW_W;
  localparam int LOW_HIGH_W = DIFF_LOW_W + GAIN_HIGH_W;
  localparam int HIGH_LOW_W = DIFF_HIGH_W + GAIN_LOW_W;
  localparam int HIGH_HIGH_W = DIFF_HIGH_W + GAIN_HIGH_W;
  localparam int PART_LOW_W = DIFF_W + GAIN_LOW_W;
  localparam int PART_HIGH_W = DIFF_W + GAIN_HIGH_W;
  localparam int PRODUCT_W = DIFF_W + GAIN_W;
  localparam int QUOTIENT_W = PRODUCT_W - CAL_FRAC;
  localparam int FRACTION_W = CAL_FRAC + 1;
  localparam int UPPER_LOW_W = PART_LOW_W - CAL_FRAC;
  localparam int UPPER_HIGH_W = QUOTIENT_W;
  localparam logic [E_W-1:0] ENERGY_MIN = E_W'(1);
  localparam logic [E_W-1:0] ENERGY_MAX = {E_W{1'b1}};

  // Halves of the difference, each with its own copy of both gain bytes
  localparam int HALVES = 2;
  localparam int LOW = 0;
  localparam int HIGH = 1;

  logic        [       RAW_W-1:0]                  raw_r;
  logic        [   PED_SUM_W-1:0]                  pedestal_sum_r;
  logic        [      GAIN_W-1:0]                  gain_r;
  logic signed [      DIFF_W-1:0]                  diff_r;
  logic        [      HALVES-1:0][ GAIN_LOW_W-1:0] gain_low_r;
  logic        [      HALVES-1:0][GAIN_HIGH_W-1:0] gain_high_r;
  logic        [  DIFF_LOW_W-1:0]                  diff_low;
  logic signed [ DIFF_HIGH_W-1:0]                  diff_high;
  logic        [   LOW_LOW_W-1:0]                  low_by_low_r;
  logic        [  LOW_HIGH_W-1:0]                  low_by_high_r;
  logic signed [  HIGH_LOW_W-1:0]                  high_by_low_r;
  logic signed [ HIGH_HIGH_W-1:0]                  high_by_high_r;
  logic signed [  PART_LOW_W-1:0]                  part_low_r;
  logic signed [ PART_HIGH_W-1:0]                  part_high_r;
  logic        [  FRACTION_W-1:0]                  fraction_r;
  logic signed [ UPPER_LOW_W-1:0]                  upper_low_r;
  logic signed [UPPER_HIGH_W-1:0]                  upper_high_r;
  logic signed [  QUOTIENT_W-1:0]                  quotient;
  logic                                            round_up;
  logic                                            negative_r;
  logic                                            saturated_r;
  logic        [         E_W-1:0]                  quotient_low_r;
  logic                                            round_up_r;
  logic        [         E_W-1:0]                  rounded;
  energy_t                                         energy_r;

  // Form the pedestal sum
  always_ff @(posedge i_clk) begin
    raw_r <= i_raw;
    pedestal_sum_r <= PED_SUM_W'(i_pedestal) * PED_SUM_W'(i_nsamples);
    gain_r <= i_gain;
  end

  // Subtract it, and copy the gain bytes so that each multiplier drives its own
  always_ff @(posedge i_clk) begin
    diff_r <= $signed(DIFF_W'({raw_r, PED_FRAC'(0)})) - $signed(DIFF_W'(pedestal_sum_r));
    for (int half = 0; half < HALVES; half++) begin
      gain_low_r[half]  <= gain_r[GAIN_LOW_W-1:0];
      gain_high_r[half] <= gain_r[GAIN_W-1:GAIN_LOW_W];
    end
  end

  // Multiply each half of the difference by each gain byte
  assign diff_low  = diff_r[DIFF_LOW_W-1:0];
  assign diff_high = diff_r[DIFF_W-1:DIFF_LOW_W];

  always_ff @(posedge i_clk) begin
    low_by_low_r   <= LOW_LOW_W'(diff_low) * gain_low_r[LOW];
    low_by_high_r  <= LOW_HIGH_W'(diff_low) * gain_high_r[LOW];
    high_by_low_r  <= diff_high * $signed({1'b0, gain_low_r[HIGH]});
    high_by_high_r <= diff_high * $signed({1'b0, gain_high_r[HIGH]});
  end

  // Join the halves into the product with each gain byte
  always_ff @(posedge i_clk) begin
    part_low_r  <= PART_LOW_W'(low_by_low_r) + (PART_LOW_W'(high_by_low_r) << DIFF_LOW_W);
    part_high_r <= PART_HIGH_W'(low_by_high_r) + (PART_HIGH_W'(high_by_high_r) << DIFF_LOW_W);
  end

  // Add the fraction bits apart from the quotient bits, to keep each carry chain short
  always_ff @(posedge i_clk) begin
    fraction_r <= FRACTION_W'(part_low_r[CAL_FRAC-1:0])
        + FRACTION_W'({part_high_r[CAL_FRAC-GAIN_LOW_W-1:0], GAIN_LOW_W'(0)});
    upper_low_r <= part_low_r[PART_LOW_W-1:CAL_FRAC];
    upper_high_r <= part_high_r[CAL_FRAC-GAIN_LOW_W+:UPPER_HIGH_W];
  end

  // Add the quotient bits with the fraction carry, then decide the rounding and the clamp
  assign quotient = QUOTIENT_W'(upper_low_r) + upper_high_r + QUOTIENT_W'(fraction_r[CAL_FRAC]);
  assign round_up = fraction_r[CAL_FRAC-1] && ((fraction_r[CAL_FRAC-2:0] != '0) || quotient[0]);

  always_ff @(posedge i_clk) begin
    negative_r <= quotient < 0;
    saturated_r <= quotient >= $signed(QUOTIENT_W'(ENERGY_MAX));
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

  // Below saturation the quotient fits the energy field. The check runs from the quotient of the
  // cycle before, so that registers holding a random start state are never compared with each other.
  a_quotient_fits :
  assert property (!$isunknown(
      quotient
  ) && (quotient >= 0) && (quotient < $signed(
      QUOTIENT_W'(ENERGY_MAX)
  )) |=> !negative_r && !saturated_r && (quotient_low_r != ENERGY_MAX));
`endif

endmodule

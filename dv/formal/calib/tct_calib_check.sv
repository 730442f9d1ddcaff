// Calibration proof harness

module tct_calib_check
  import tct_pkg::*;
(
    input logic               i_clk,
    input logic [  RAW_W-1:0] i_raw,
    input logic [  PED_W-1:0] i_pedestal,
    input logic [ GAIN_W-1:0] i_gain,
    input logic [NSAMP_W-1:0] i_nsamples
);

  localparam int WIDE_W = 48;
  localparam int QUARTERS = 4;

  // Cycles from the inputs to the difference, and from the partial products to the energy
  localparam int DIFF_DELAY = 2;
  localparam int ROUND_DELAY = 3;
  localparam int FILL_W = DIFF_DELAY + 2 + ROUND_DELAY;

  energy_t                                   dut_energy;
  energy_t                                   ref_energy;
  logic signed [     WIDE_W-1:0]             exact_diff;
  logic signed [     WIDE_W-1:0]             stage_raw;
  logic signed [     WIDE_W-1:0]             stage_pedestal;
  logic signed [     WIDE_W-1:0]             stage_nsamples;
  logic signed [     WIDE_W-1:0]             stage_diff;
  logic signed [     WIDE_W-1:0]             stage_gain;
  logic signed [     WIDE_W-1:0]             stage_diff_low;
  logic signed [     WIDE_W-1:0]             stage_diff_high;
  logic signed [     WIDE_W-1:0]             stage_gain_low;
  logic signed [     WIDE_W-1:0]             stage_gain_high;
  logic signed [   QUARTERS-1:0][WIDE_W-1:0] stage_quarter;
  logic signed [     WIDE_W-1:0]             stage_low;
  logic signed [     WIDE_W-1:0]             stage_high;
  logic signed [ DIFF_DELAY-1:0][WIDE_W-1:0] expected_diff_r;
  logic        [ DIFF_DELAY-1:0][GAIN_W-1:0] gain_r;
  logic signed [   QUARTERS-1:0][WIDE_W-1:0] expected_quarter_r;
  logic signed [     WIDE_W-1:0]             expected_low_r;
  logic signed [     WIDE_W-1:0]             expected_high_r;
  energy_t     [ROUND_DELAY-1:0]             expected_r;
  // The fill marks start at zero so that the first results are not compared
  logic        [     FILL_W-1:0]             filled_r = '0;

  tct_calib u_dut (
      .i_clk     (i_clk),
      .i_raw     (i_raw),
      .i_pedestal(i_pedestal),
      .i_gain    (i_gain),
      .i_nsamples(i_nsamples),
      .o_energy  (dut_energy)
  );

  // Exact difference of the inputs, in wide arithmetic
  assign stage_raw = WIDE_W'(i_raw);
  assign stage_pedestal = WIDE_W'(i_pedestal);
  assign stage_nsamples = WIDE_W'(i_nsamples);
  assign exact_diff = stage_raw * 16 - stage_pedestal * stage_nsamples;

  // Halves of the difference register and bytes of the gain that came with it
  assign stage_diff = WIDE_W'(u_dut.diff_r);
  assign stage_gain = WIDE_W'(gain_r[DIFF_DELAY-1]);

  tct_calib_split u_split (
      .i_diff     (stage_diff),
      .i_gain     (stage_gain),
      .o_diff_low (stage_diff_low),
      .o_diff_high(stage_diff_high),
      .o_gain_low (stage_gain_low),
      .o_gain_high(stage_gain_high)
  );

  // Products of the halves and partial products as wide numbers
  assign stage_quarter[0] = WIDE_W'(u_dut.low_by_low_r);
  assign stage_quarter[1] = WIDE_W'(u_dut.low_by_high_r);
  assign stage_quarter[2] = WIDE_W'(u_dut.high_by_low_r);
  assign stage_quarter[3] = WIDE_W'(u_dut.high_by_high_r);
  assign stage_low = WIDE_W'(u_dut.part_low_r);
  assign stage_high = WIDE_W'(u_dut.part_high_r);

  // Reference rounding of the value held in the partial product registers
  tct_calib_round_ref u_round (
      .i_exact (stage_low + stage_high * 256),
      .o_energy(ref_energy)
  );

  always_ff @(posedge i_clk) begin
    expected_diff_r <= {expected_diff_r[DIFF_DELAY-2:0], exact_diff};
    gain_r <= {gain_r[DIFF_DELAY-2:0], i_gain};
    expected_quarter_r[0] <= stage_diff_low * stage_gain_low;
    expected_quarter_r[1] <= stage_diff_low * stage_gain_high;
    expected_quarter_r[2] <= stage_diff_high * stage_gain_low;
    expected_quarter_r[3] <= stage_diff_high * stage_gain_high;
    expected_low_r <= stage_quarter[0] + stage_quarter[2] * 4096;
    expected_high_r <= stage_quarter[1] + stage_quarter[3] * 4096;
    expected_r <= {expected_r[ROUND_DELAY-2:0], ref_energy};
    filled_r <= {filled_r[FILL_W-2:0], 1'b1};
  end

  // The difference register holds the exact difference of the inputs
  a_difference :
  assert property (@(posedge i_clk) !filled_r[DIFF_DELAY-1] ||
      (stage_diff == expected_diff_r[DIFF_DELAY-1]));

  // Each half of the difference times each gain byte is exact
  for (genvar quarter = 0; quarter < QUARTERS; quarter++) begin : g_quarter
    a_quarter :
    assert property (@(posedge i_clk) !filled_r[DIFF_DELAY] ||
        (stage_quarter[quarter] == expected_quarter_r[quarter]));
  end

  // The partial products join the halves exactly
  a_partial_low :
  assert property (@(posedge i_clk) !filled_r[DIFF_DELAY+1] || (stage_low == expected_low_r));

  a_partial_high :
  assert property (@(posedge i_clk) !filled_r[DIFF_DELAY+1] || (stage_high == expected_high_r));

  // The later stages round and clamp whatever the partial product registers held
  a_rounding :
  assert property (@(posedge i_clk) !filled_r[FILL_W-1] ||
      (dut_energy == expected_r[ROUND_DELAY-1]));

endmodule

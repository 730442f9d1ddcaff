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
  localparam int GAIN_LOW_W = 8;

  energy_t                  dut_energy;
  energy_t                  ref_energy;
  logic signed [WIDE_W-1:0] exact_diff;
  logic signed [WIDE_W-1:0] exact_low;
  logic signed [WIDE_W-1:0] exact_high;
  logic signed [WIDE_W-1:0] stage_low;
  logic signed [WIDE_W-1:0] stage_high;
  logic signed [WIDE_W-1:0] stage_raw;
  logic signed [WIDE_W-1:0] stage_pedestal;
  logic signed [WIDE_W-1:0] stage_nsamples;
  logic signed [WIDE_W-1:0] stage_gain;
  logic signed [WIDE_W-1:0] expected_low_r;
  logic signed [WIDE_W-1:0] expected_high_r;
  logic signed [WIDE_W-1:0] delay_low_r;
  logic signed [WIDE_W-1:0] delay_high_r;
  energy_t     [       1:0] expected_r;
  // The fill marks start at zero so that the first results are not compared
  logic        [       3:0] filled_r = '0;

  tct_calib u_dut (
      .i_clk     (i_clk),
      .i_raw     (i_raw),
      .i_pedestal(i_pedestal),
      .i_gain    (i_gain),
      .i_nsamples(i_nsamples),
      .o_energy  (dut_energy)
  );

  // Exact partial products of the inputs, in wide arithmetic
  assign stage_raw = WIDE_W'(i_raw);
  assign stage_pedestal = WIDE_W'(i_pedestal);
  assign stage_nsamples = WIDE_W'(i_nsamples);
  assign stage_gain = WIDE_W'(i_gain);
  assign exact_diff = stage_raw * 16 - stage_pedestal * stage_nsamples;
  assign exact_low = exact_diff * (stage_gain % 256);
  assign exact_high = exact_diff * (stage_gain / 256);

  // The partial product registers as wide numbers
  assign stage_low = WIDE_W'(u_dut.part_low_r);
  assign stage_high = WIDE_W'(u_dut.part_high_r);

  // Reference rounding of the value held in the partial product registers
  tct_calib_round_ref u_round (
      .i_exact (stage_low + stage_high * 256),
      .o_energy(ref_energy)
  );

  always_ff @(posedge i_clk) begin
    expected_low_r <= exact_low;
    expected_high_r <= exact_high;
    delay_low_r <= expected_low_r;
    delay_high_r <= expected_high_r;
    expected_r <= {expected_r[0], ref_energy};
    filled_r <= {filled_r[2:0], 1'b1};
  end

  // Stages 1 and 2 hold the exact partial products of the inputs two cycles earlier
  a_partial_low :
  assert property (@(posedge i_clk) !filled_r[1] || (stage_low == delay_low_r));

  a_partial_high :
  assert property (@(posedge i_clk) !filled_r[1] || (stage_high == delay_high_r));

  // Stages 3 and 4 round and clamp whatever the partial product registers held
  a_rounding :
  assert property (@(posedge i_clk) !filled_r[3] || (dut_energy == expected_r[1]));

endmodule

// Calibration checks

module tct_calib_sva
  import tct_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic    [  RAW_W-1:0] raw_r,
    input logic    [  PED_W-1:0] pedestal_r,
    input logic    [ GAIN_W-1:0] gain_r,
    input logic    [NSAMP_W-1:0] nsamples_r,
    input energy_t               energy
);

  localparam int WIDE_W = 48;
  localparam int LATENCY = 7;

  logic signed [ WIDE_W-1:0] exact;
  energy_t                   expected;
  energy_t     [LATENCY-1:0] expected_r;
  logic        [LATENCY-1:0] known_r;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Round the exact product of the inputs with the proof's reference
  assign exact = (WIDE_W'(raw_r) * 16 - WIDE_W'(pedestal_r) * WIDE_W'(nsamples_r))
      * WIDE_W'(gain_r);

  tct_calib_round_ref u_round (
      .i_exact (exact),
      .o_energy(expected)
  );

  // Carry the expected energy to the output, and whether its inputs were known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else begin
      known_r <= {known_r[LATENCY-2:0], !$isunknown({raw_r, pedestal_r, gain_r, nsamples_r})};
    end
    expected_r <= {expected_r[LATENCY-2:0], expected};
  end

  // The energy is the correctly rounded and clamped product, seven cycles later
  a_energy :
  assert property (known_r[LATENCY-1] |-> energy == expected_r[LATENCY-1]);

endmodule

bind tct_link_lane tct_calib_sva u_calib_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .raw_r     (raw_r),
    .pedestal_r(pedestal_r),
    .gain_r    (gain_r),
    .nsamples_r(nsamples_r),
    .energy    (energy)
);

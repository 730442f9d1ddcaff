// Calibration pulser

module tct_mult_calib_pulser
  import tct_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    // Restart at the commit switch, step once per released frame
    input  logic                i_restart,
    input  logic                i_step,
    input  logic                i_enable,
    input  logic                i_random,
    input  logic [PULSER_W-1:0] i_phase_step,
    // Two cycles after the step
    output logic                o_fire
);

  localparam logic [PULSER_W-1:0] LFSR_TAPS = 32'h8020_0003;
  localparam logic [PULSER_W-1:0] LFSR_SEED = 32'h0000_0001;

  logic [  PULSER_W:0] phase_sum;
  logic [PULSER_W-1:0] phase_r;
  logic [PULSER_W-1:0] lfsr_r;
  logic                r1_pulser_enable_r;
  logic                r1_pulser_random_r;
  logic [PULSER_W-1:0] r1_step_r;
  logic                r1_carry_r;

  // Step the phase and the LFSR
  // The restart after a commit is applied when the release arrives, a cycle before the step, so
  // that the 32-bit add has the whole stage to itself.
  assign phase_sum = {1'b0, phase_r} + {1'b0, i_phase_step};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      lfsr_r  <= LFSR_SEED;
    end else if (i_restart) begin
      phase_r <= '0;
      lfsr_r  <= LFSR_SEED;
    end else if (i_step) begin
      phase_r <= phase_sum[PULSER_W-1:0];
      lfsr_r  <= (lfsr_r >> 1) ^ (lfsr_r[0] ? LFSR_TAPS : '0);
    end
  end

  // Stage 1, carry out of the phase
  always_ff @(posedge i_clk) begin
    r1_pulser_enable_r <= i_enable;
    r1_pulser_random_r <= i_random;
    r1_step_r          <= i_phase_step;
    r1_carry_r         <= phase_sum[PULSER_W];
  end

  // Stage 2, fire on the carry or on an LFSR state below the step
  always_ff @(posedge i_clk) begin
    o_fire <= r1_pulser_enable_r && (r1_pulser_random_r ? (lfsr_r < r1_step_r) : r1_carry_r);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The LFSR never reaches its lock-up state
  a_lfsr_nonzero :
  assert property (lfsr_r != '0);

  a_restart_clears_phase :
  assert property (i_restart |=> phase_r == '0 && lfsr_r == LFSR_SEED);
`endif

endmodule

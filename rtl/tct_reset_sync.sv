// Reset synchronizer

module tct_reset_sync
  import tct_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  // The pin may change at any time, so the first stage may settle late. Simulation starts the
  // stages in reset, as the block holds unknown state until the pin has passed the stages.
`ifdef SYNTHESIS
  (* async_reg = "true" *) logic [RESET_SYNC_STAGES-1:0] stage_r;
`else
  logic [RESET_SYNC_STAGES-1:0] stage_r = '0;
`endif

  // Shift the pin through the stages
  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[RESET_SYNC_STAGES-2:0], i_rst_n};
  end

  assign o_rst_n = stage_r[RESET_SYNC_STAGES-1];

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // The output follows the pin exactly RESET_SYNC_STAGES cycles late
  a_sync_delay :
  assert property (!$isunknown(
      i_rst_n
  ) |-> ##RESET_SYNC_STAGES o_rst_n == $past(
      i_rst_n, RESET_SYNC_STAGES
  ));

  initial begin
    a_sync_stages : assert (RESET_SYNC_STAGES >= 2);
  end
`endif

endmodule

// Position data delay line

module tct_position_delay #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 1
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  // Shift one stage per cycle
  always_ff @(posedge i_clk) begin
    stage_r[0] <= i_data;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_r[stage] <= stage_r[stage-1];
    end
  end

  assign o_data = stage_r[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    a_stages : assert (STAGES >= 1);
  end
`endif

endmodule

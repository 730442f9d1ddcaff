// ASAP7 fakeram7_256x34 model

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  logic [33:0] mem_r[256];

  // Drive X on a write cycle because the library leaves the output of a write undefined
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

endmodule

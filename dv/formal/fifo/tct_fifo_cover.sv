// FIFO proof covers

module tct_fifo_cover #(
    parameter int DEPTH = 12,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   i_clk,
    input logic                   i_started,
    input logic                   i_rst_n,
    input logic                   i_push,
    input logic                   i_pop,
    input logic [COUNT_WIDTH-1:0] i_count,
    input logic [COUNT_WIDTH-1:0] i_stored,
    input logic                   i_returned
);

  // A full FIFO, traffic past stored entries and a head slot filled from the RAM
  c_full :
  cover property (@(posedge i_clk) i_started && i_rst_n && i_count == COUNT_WIDTH'(DEPTH));

  c_push_pop_stored :
  cover property (@(posedge i_clk) i_started && i_rst_n && i_push && i_pop && i_stored != '0);

  c_refill :
  cover property (@(posedge i_clk) i_started && i_rst_n && i_returned);

endmodule

// Ideal FIFO for proofs

// The ports and their timing are those of tct_fifo. Every entry is a register, so a word can be
// popped in the cycle after its push and the head never waits for a read.
module tct_fifo_ideal #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 32,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  logic [      WIDTH-1:0] i_push_data,
    output logic                   o_pop_valid,
    input  logic                   i_pop_ready,
    output logic [      WIDTH-1:0] o_pop_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic                   push;
  logic                   pop;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] write_slot;
  logic [      WIDTH-1:0] entry_r    [DEPTH];

  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // Entries are kept oldest first, so a pop shifts them down by one
  assign write_slot = count_r - COUNT_WIDTH'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && (write_slot == COUNT_WIDTH'(slot))) begin
        entry_r[slot] <= i_push_data;
      end else if (pop && (slot + 1 < DEPTH)) begin
        entry_r[slot] <= entry_r[slot+1];
      end
    end
  end

  assign o_push_ready = i_rst_n && (count_r != FULL_COUNT);
  assign o_pop_valid = i_rst_n && (count_r != '0);
  assign o_pop_data = entry_r[0];
  assign o_count = count_r;

endmodule

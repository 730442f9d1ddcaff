// FIFO proof harness

module tct_fifo_check #(
    parameter int DEPTH = 12,
    parameter int WIDTH = 22
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push_valid,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop_ready
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   push_ready;
  logic                   pop_valid;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;
  logic                   ideal_push_ready;
  logic                   ideal_pop_valid;
  logic [      WIDTH-1:0] ideal_pop_data;
  logic [COUNT_WIDTH-1:0] ideal_count;

  logic                   started_r = 1'b0;

  tct_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  tct_fifo_ideal #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ideal (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(ideal_push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (ideal_pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (ideal_pop_data),
      .o_count     (ideal_count)
  );

  // Reset in the first cycle, free after it
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Ports
  a_push_ready :
  assert property (@(posedge i_clk) !started_r || push_ready == ideal_push_ready);

  a_pop_valid :
  assert property (@(posedge i_clk) !started_r || pop_valid == ideal_pop_valid);

  a_count :
  assert property (@(posedge i_clk) !started_r || count == ideal_count);

  a_pop_data :
  assert property (@(posedge i_clk) !started_r || !pop_valid || pop_data == ideal_pop_data);

`ifdef TCT_FIFO_COVER
  tct_fifo_cover #(
      .DEPTH(DEPTH)
  ) u_cover (
      .i_clk     (i_clk),
      .i_started (started_r),
      .i_rst_n   (i_rst_n),
      .i_push    (i_push_valid && push_ready),
      .i_pop     (pop_valid && i_pop_ready),
      .i_count   (count),
      .i_stored  (u_dut.stored_r),
      .i_returned(u_dut.returned)
  );
`endif

endmodule

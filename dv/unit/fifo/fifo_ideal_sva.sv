// FIFO checks against the ideal FIFO

module fifo_ideal_sva #(
    parameter string NAME = "fifo",
    parameter int DEPTH = 16,
    parameter int WIDTH = 32,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push_valid,
    input  logic                   i_push_ready,
    input  logic [      WIDTH-1:0] i_push_data,
    input  logic                   i_pop_valid,
    input  logic                   i_pop_ready,
    input  logic [      WIDTH-1:0] i_pop_data,
    input  logic [COUNT_WIDTH-1:0] i_count,
    output int                     o_compared,
    output int                     o_failed
);

  logic                   ideal_push_ready;
  logic                   ideal_pop_valid;
  logic [      WIDTH-1:0] ideal_pop_data;
  logic [COUNT_WIDTH-1:0] ideal_count;
  logic                   reset_seen_r = 1'b0;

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

  // Compare from the cycle after the first reset, when both counts are known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  initial begin
    o_compared = 0;
    o_failed   = 0;
  end

  always @(posedge i_clk) begin
    if (reset_seen_r) begin
      o_compared++;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  a_push_ready :
  assert property (reset_seen_r |-> i_push_ready == ideal_push_ready)
  else begin
    o_failed++;
    $error("%s: push_ready %b, ideal %b", NAME, $sampled(i_push_ready), $sampled(ideal_push_ready));
  end

  a_pop_valid :
  assert property (reset_seen_r |-> i_pop_valid == ideal_pop_valid)
  else begin
    o_failed++;
    $error("%s: pop_valid %b, ideal %b", NAME, $sampled(i_pop_valid), $sampled(ideal_pop_valid));
  end

  a_count :
  assert property (reset_seen_r |-> i_count == ideal_count)
  else begin
    o_failed++;
    $error("%s: count %0d, ideal %0d", NAME, $sampled(i_count), $sampled(ideal_count));
  end

  a_pop_data :
  assert property (reset_seen_r && i_pop_valid |-> i_pop_data == ideal_pop_data)
  else begin
    o_failed++;
    $error("%s: pop_data %h, ideal %h", NAME, $sampled(i_pop_data), $sampled(ideal_pop_data));
  end

endmodule

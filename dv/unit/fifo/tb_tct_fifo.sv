// FIFO unit test

module tb_tct_fifo;

  localparam int CHECKERS = 6;
  localparam int CYCLES = 20000;
  localparam int TIMEOUT = 10 * (CYCLES + 2000);

  logic clk = 1'b0;
  int passed[CHECKERS];
  int failed[CHECKERS];
  logic done[CHECKERS];

  always #5 clk = ~clk;

  // Flop storage
  fifo_checker #(
      .NAME  ("fifo 3x8"),
      .DEPTH (3),
      .WIDTH (8),
      .SEED  (31),
      .CYCLES(CYCLES)
  ) u_depth_3 (
      .i_clk   (clk),
      .o_passed(passed[0]),
      .o_failed(failed[0]),
      .o_done  (done[0])
  );

  fifo_checker #(
      .NAME  ("fifo 4x8"),
      .DEPTH (4),
      .WIDTH (8),
      .SEED  (32),
      .CYCLES(CYCLES)
  ) u_depth_4 (
      .i_clk   (clk),
      .o_passed(passed[1]),
      .o_failed(failed[1]),
      .o_done  (done[1])
  );

  fifo_checker #(
      .NAME  ("fifo 5x12"),
      .DEPTH (5),
      .WIDTH (12),
      .SEED  (33),
      .CYCLES(CYCLES)
  ) u_depth_5 (
      .i_clk   (clk),
      .o_passed(passed[2]),
      .o_failed(failed[2]),
      .o_done  (done[2])
  );

  fifo_checker #(
      .NAME  ("fifo 16x32"),
      .DEPTH (16),
      .WIDTH (32),
      .SEED  (34),
      .CYCLES(CYCLES)
  ) u_depth_16 (
      .i_clk   (clk),
      .o_passed(passed[3]),
      .o_failed(failed[3]),
      .o_done  (done[3])
  );

  // Macro storage
  fifo_checker #(
      .NAME  ("fifo 100x64"),
      .DEPTH (100),
      .WIDTH (64),
      .SEED  (35),
      .CYCLES(CYCLES)
  ) u_depth_100 (
      .i_clk   (clk),
      .o_passed(passed[4]),
      .o_failed(failed[4]),
      .o_done  (done[4])
  );

  fifo_checker #(
      .NAME  ("fifo 300x40"),
      .DEPTH (300),
      .WIDTH (40),
      .SEED  (36),
      .CYCLES(CYCLES)
  ) u_depth_300 (
      .i_clk   (clk),
      .o_passed(passed[5]),
      .o_failed(failed[5]),
      .o_done  (done[5])
  );

  // Stop a hung run
  initial begin
    #(TIMEOUT);
    $fatal(1, "tb_tct_fifo: timed out");
  end

  initial begin
    int passed_total;
    int failed_total;

    $display("tb_tct_fifo: %0d checkers, %0d random cycles each", CHECKERS, CYCLES);
    for (int index = 0; index < CHECKERS; index++) begin
      wait (done[index] === 1'b1);
    end

    passed_total = 0;
    failed_total = 0;
    for (int index = 0; index < CHECKERS; index++) begin
      passed_total += passed[index];
      failed_total += failed[index];
    end
    $display("%0d passed, %0d failed", passed_total, failed_total);
    if (failed_total != 0) begin
      $fatal(1, "tb_tct_fifo: %0d checks failed", failed_total);
    end
    $finish;
  end

endmodule

// RAM wrapper unit test

module tb_tct_ram;

  localparam int CHECKERS = 11;
  localparam int CYCLES = 20000;
  localparam int TIMEOUT = 10 * (CYCLES + 8192);

  logic clk = 1'b0;
  int passed[CHECKERS];
  int failed[CHECKERS];
  logic done[CHECKERS];

  always #5 clk = ~clk;

  // Flop arrays
  ram_1p_checker #(
      .NAME  ("ram_1p 48x20 flops"),
      .DEPTH (48),
      .WIDTH (20),
      .SEED  (11),
      .CYCLES(CYCLES)
  ) u_1p_flops (
      .i_clk   (clk),
      .o_passed(passed[0]),
      .o_failed(failed[0]),
      .o_done  (done[0])
  );

  ram_1p_checker #(
      .NAME  ("ram_1p 128x32 flops"),
      .DEPTH (128),
      .WIDTH (32),
      .SEED  (12),
      .CYCLES(CYCLES)
  ) u_1p_flops_max (
      .i_clk   (clk),
      .o_passed(passed[1]),
      .o_failed(failed[1]),
      .o_done  (done[1])
  );

  ram_1r1w_checker #(
      .NAME  ("ram_1r1w 40x24 flops"),
      .DEPTH (40),
      .WIDTH (24),
      .SEED  (13),
      .CYCLES(CYCLES)
  ) u_1r1w_flops (
      .i_clk   (clk),
      .o_passed(passed[2]),
      .o_failed(failed[2]),
      .o_done  (done[2])
  );

  ram_1r1w_checker #(
      .NAME  ("ram_1r1w 1x8 flops"),
      .DEPTH (1),
      .WIDTH (8),
      .SEED  (14),
      .CYCLES(CYCLES)
  ) u_1r1w_flops_single (
      .i_clk   (clk),
      .o_passed(passed[3]),
      .o_failed(failed[3]),
      .o_done  (done[3])
  );

  // Macro arrays, one row and several rows with a part-filled last column
  ram_1p_checker #(
      .NAME  ("ram_1p 200x24 macro"),
      .DEPTH (200),
      .WIDTH (24),
      .SEED  (21),
      .CYCLES(CYCLES)
  ) u_1p_macro (
      .i_clk   (clk),
      .o_passed(passed[4]),
      .o_failed(failed[4]),
      .o_done  (done[4])
  );

  ram_1p_checker #(
      .NAME  ("ram_1p 600x40 macro"),
      .DEPTH (600),
      .WIDTH (40),
      .SEED  (22),
      .CYCLES(CYCLES)
  ) u_1p_macro_tiled (
      .i_clk   (clk),
      .o_passed(passed[5]),
      .o_failed(failed[5]),
      .o_done  (done[5])
  );

  ram_1r1w_checker #(
      .NAME  ("ram_1r1w 100x64 macro"),
      .DEPTH (100),
      .WIDTH (64),
      .SEED  (23),
      .CYCLES(CYCLES)
  ) u_1r1w_macro (
      .i_clk   (clk),
      .o_passed(passed[6]),
      .o_failed(failed[6]),
      .o_done  (done[6])
  );

  ram_1r1w_checker #(
      .NAME  ("ram_1r1w 300x70 macro"),
      .DEPTH (300),
      .WIDTH (70),
      .SEED  (24),
      .CYCLES(CYCLES)
  ) u_1r1w_macro_tiled (
      .i_clk   (clk),
      .o_passed(passed[7]),
      .o_failed(failed[7]),
      .o_done  (done[7])
  );

  // Shapes that pick the other platform macros: a record-ring group of seven 2048x39 macros, a
  // half-used 2048x39, and 64-deep register files
  ram_1p_checker #(
      .NAME  ("ram_1p 2048x256 macro"),
      .DEPTH (2048),
      .WIDTH (256),
      .SEED  (25),
      .CYCLES(CYCLES)
  ) u_1p_macro_deep (
      .i_clk   (clk),
      .o_passed(passed[8]),
      .o_failed(failed[8]),
      .o_done  (done[8])
  );

  ram_1p_checker #(
      .NAME  ("ram_1p 1024x38 macro"),
      .DEPTH (1024),
      .WIDTH (38),
      .SEED  (26),
      .CYCLES(CYCLES)
  ) u_1p_macro_half (
      .i_clk   (clk),
      .o_passed(passed[9]),
      .o_failed(failed[9]),
      .o_done  (done[9])
  );

  ram_1r1w_checker #(
      .NAME  ("ram_1r1w 64x300 macro"),
      .DEPTH (64),
      .WIDTH (300),
      .SEED  (27),
      .CYCLES(CYCLES)
  ) u_1r1w_macro_shallow (
      .i_clk   (clk),
      .o_passed(passed[10]),
      .o_failed(failed[10]),
      .o_done  (done[10])
  );

  // Stop a hung run
  initial begin
    #(TIMEOUT);
    $fatal(1, "tb_tct_ram: timed out");
  end

  initial begin
    int passed_total;
    int failed_total;

    $display("tb_tct_ram: %0d checkers, %0d random cycles each", CHECKERS, CYCLES);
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
      $fatal(1, "tb_tct_ram: %0d checks failed", failed_total);
    end
    $finish;
  end

endmodule

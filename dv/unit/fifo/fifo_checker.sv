// FIFO checker

module fifo_checker #(
    parameter string NAME = "fifo",
    parameter int DEPTH = 16,
    parameter int WIDTH = 32,
    parameter int SEED = 1,
    parameter int CYCLES = 10000
) (
    input  logic i_clk,
    output int   o_passed,
    output int   o_failed,
    output logic o_done
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 400;
  localparam int STREAM_CYCLES = 1000;
  localparam int REPORT_EVERY = CYCLES / 4;

  logic rst_n;
  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;
  int ideal_compared;
  int ideal_failed;

  logic [WIDTH-1:0] queue[$];
  int push_percent;
  int pop_percent;
  int starved_cycles;
  int reset_cycles;
  logic was_in_reset;
  int resets;
  int pops;

  tct_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  // Concurrent checks against the ideal FIFO
  fifo_ideal_sva #(
      .NAME (NAME),
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ideal_sva (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid),
      .i_push_ready(push_ready),
      .i_push_data (push_data),
      .i_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .i_pop_data  (pop_data),
      .i_count     (count),
      .o_compared  (ideal_compared),
      .o_failed    (ideal_failed)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      o_passed++;
    end else begin
      o_failed++;
      if (o_failed <= 10) begin
        $error("%s: %s (count %0d, model %0d)", NAME, what, count, queue.size());
      end
    end
  endtask

  // Check the outputs against the model while the inputs of the cycle are driven
  task automatic check_outputs();
    if (!rst_n) begin
      check(!push_ready && !pop_valid, "handshake open in reset");
      if (was_in_reset) begin
        check(count == '0, "count not cleared by reset");
      end
      return;
    end
    check(count == COUNT_WIDTH'(queue.size()), "count differs from model");
    check(push_ready == (queue.size() < DEPTH), "push_ready differs from model");
    if (pop_valid) begin
      starved_cycles = 0;
      check(queue.size() != 0, "pop_valid while empty");
      if (queue.size() != 0) begin
        check(pop_data === queue[0], $sformatf("pop_data %h, expected %h", pop_data, queue[0]));
      end
    end else if (queue.size() != 0) begin
      starved_cycles++;
      check(starved_cycles <= 1, "head entry late by more than one cycle");
    end
  endtask

  // Keep valid and data while the push waits
  task automatic drive_inputs();
    if (!push_valid || push_ready) begin
      push_valid = chance(push_percent);
      push_data  = random_word();
    end
    pop_ready = chance(pop_percent);
  endtask

  // Apply the transfers of this cycle to the model
  task automatic update_model();
    if (pop_valid && pop_ready) begin
      void'(queue.pop_front());
      pops++;
    end
    if (push_valid && push_ready) begin
      queue.push_back(push_data);
    end
  endtask

  task automatic cycle(bit allow_reset);
    @(negedge i_clk);
    was_in_reset = !rst_n;

    // Start or end a reset
    if (reset_cycles > 0) begin
      reset_cycles--;
    end else if (allow_reset && $urandom_range(999, 0) == 0) begin
      reset_cycles = $urandom_range(3, 1);
      resets++;
    end
    rst_n = (reset_cycles == 0);

    // Push in the first cycle after a reset
    drive_inputs();
    if (was_in_reset && rst_n) begin
      push_valid = 1'b1;
    end

    #1;
    check_outputs();
    if (!rst_n) begin
      queue.delete();
      starved_cycles = 0;
    end
    update_model();
  endtask

  initial begin
    void'($urandom(SEED));
    o_passed = 0;
    o_failed = 0;
    o_done = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    push_percent = 50;
    pop_percent = 50;
    starved_cycles = 0;
    resets = 0;
    was_in_reset = 1'b0;
    pops = 0;

    // Reset out of the random start state
    rst_n = 1'b0;
    reset_cycles = 3;
    repeat (4) cycle(1'b0);

    // Random traffic, with the rates changed every phase
    for (int index = 0; index < CYCLES; index++) begin
      if (index % PHASE_CYCLES == 0) begin
        push_percent = $urandom_range(100, 5);
        pop_percent  = $urandom_range(100, 5);
      end
      if (index % REPORT_EVERY == 0) begin
        $display("%s: cycle %0d of %0d, push %0d%%, pop %0d%%, %0d passed, %0d failed", NAME,
                 index, CYCLES, push_percent, pop_percent, o_passed, o_failed);
      end
      cycle(1'b1);
    end

    // Measure the rate at full load
    push_percent = 100;
    pop_percent  = 100;
    repeat (8) cycle(1'b0);
    pops = 0;
    repeat (STREAM_CYCLES) cycle(1'b0);
    $display("%s: %0d pops in %0d streaming cycles", NAME, pops, STREAM_CYCLES);
    check(pops == STREAM_CYCLES, "full rate not sustained");

    // Fold in the concurrent checks
    $display("%s: ideal FIFO compared in %0d cycles, %0d mismatches", NAME, ideal_compared,
             ideal_failed);
    check(ideal_compared > CYCLES, "ideal FIFO checks did not run");
    check(ideal_failed == 0, "outputs differ from the ideal FIFO");

    $display("%s: done, %0d resets, %0d passed, %0d failed", NAME, resets, o_passed, o_failed);
    o_done = 1'b1;
  end

endmodule

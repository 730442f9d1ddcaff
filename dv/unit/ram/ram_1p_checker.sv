// Single-port RAM checker

module ram_1p_checker
  import tct_pkg::*;
#(
    parameter string NAME = "ram_1p",
    parameter int DEPTH = 64,
    parameter int WIDTH = 16,
    parameter int SEED = 1,
    parameter int CYCLES = 10000
) (
    input  logic i_clk,
    output int   o_passed,
    output int   o_failed,
    output logic o_done
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int REPORT_EVERY = CYCLES / 4;
  localparam int RESET_AT = CYCLES / 2;

  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  logic rst_n;
  logic held_valid;
  logic [WIDTH-1:0] held;
  int held_addr;
  logic pipe_valid[RAM_READ_LATENCY];
  logic [WIDTH-1:0] pipe_expected[RAM_READ_LATENCY];
  int pipe_addr[RAM_READ_LATENCY];
  logic next_valid;
  logic [WIDTH-1:0] next_expected;
  int next_addr;

  tct_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // Compare the output with the read of three cycles ago, or the last read before it, while the
  // next access is driven
  task automatic check_read();
    #1;
    if (pipe_valid[RAM_READ_LATENCY-1]) begin
      held_valid = 1'b1;
      held = pipe_expected[RAM_READ_LATENCY-1];
      held_addr = pipe_addr[RAM_READ_LATENCY-1];
    end
    if (held_valid) begin
      if (rdata === held) begin
        o_passed++;
      end else begin
        o_failed++;
        if (o_failed <= 10) begin
          $error("%s: address %0d read %h, expected %h", NAME, held_addr, rdata, held);
        end
      end
    end

    // Drop the reads of this cycle and the last, which a reset cancels
    if (!rst_n) begin
      pipe_valid[0] = 1'b0;
      next_valid = 1'b0;
    end

    // Shift the reads in flight
    for (int stage = RAM_READ_LATENCY - 1; stage > 0; stage--) begin
      pipe_valid[stage] = pipe_valid[stage-1];
      pipe_expected[stage] = pipe_expected[stage-1];
      pipe_addr[stage] = pipe_addr[stage-1];
    end
    pipe_valid[0] = next_valid;
    pipe_expected[0] = next_expected;
    pipe_addr[0] = next_addr;
    next_valid = 1'b0;
  endtask

  task automatic drive_idle();
    en = 1'b0;
    we = 1'b0;
  endtask

  task automatic drive_write(int address, logic [WIDTH-1:0] data);
    en = 1'b1;
    we = 1'b1;
    addr = ADDR_WIDTH'(address);
    wdata = data;
    model[address] = data;
    next_valid = 1'b0;
  endtask

  task automatic drive_read(int address);
    en = 1'b1;
    we = 1'b0;
    addr = ADDR_WIDTH'(address);
    wdata = random_word();
    next_expected = model[address];
    next_addr = address;
    next_valid = 1'b1;
  endtask

  initial begin
    void'($urandom(SEED));
    o_passed = 0;
    o_failed = 0;
    o_done = 1'b0;
    held_valid = 1'b0;
    next_valid = 1'b0;
    for (int stage = 0; stage < RAM_READ_LATENCY; stage++) begin
      pipe_valid[stage] = 1'b0;
    end
    addr  = '0;
    wdata = '0;
    drive_idle();

    // Reset for two cycles
    rst_n = 1'b0;
    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    // Fill every address
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge i_clk);
      drive_write(address, random_word());
      check_read();
    end

    // Read every address back
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge i_clk);
      drive_read(address);
      check_read();
    end

    // Random traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      if (cycle % REPORT_EVERY == 0) begin
        $display("%s: cycle %0d of %0d, %0d passed, %0d failed", NAME, cycle, CYCLES, o_passed,
                 o_failed);
      end
      rst_n = (cycle < RESET_AT) || (cycle >= RESET_AT + 2);
      if (!rst_n) begin
        drive_idle();
      end else begin
        case ($urandom_range(
            3, 0
        ))
          0: drive_idle();
          1: drive_write($urandom_range(DEPTH - 1, 0), random_word());
          default: drive_read($urandom_range(DEPTH - 1, 0));
        endcase
      end
      check_read();
    end

    // Drain the reads in flight
    repeat (RAM_READ_LATENCY) begin
      @(negedge i_clk);
      drive_idle();
      check_read();
    end
    $display("%s: done, %0d passed, %0d failed", NAME, o_passed, o_failed);
    o_done = 1'b1;
  end

endmodule

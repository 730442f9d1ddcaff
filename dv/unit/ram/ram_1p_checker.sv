// Single-port RAM checker

module ram_1p_checker #(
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

  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  logic expect_valid;
  logic [WIDTH-1:0] expected;
  int expected_addr;
  logic next_valid;
  logic [WIDTH-1:0] next_expected;
  int next_addr;

  tct_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // Compare the read register with the model while the next access is driven
  task automatic check_read();
    #1;
    if (expect_valid) begin
      if (rdata === expected) begin
        o_passed++;
      end else begin
        o_failed++;
        if (o_failed <= 10) begin
          $error("%s: address %0d read %h, expected %h", NAME, expected_addr, rdata, expected);
        end
      end
    end
    expect_valid = next_valid;
    expected = next_expected;
    expected_addr = next_addr;
  endtask

  task automatic drive_idle();
    en = 1'b0;
    we = 1'b0;
  endtask

  // A write leaves the read register undefined on the macro path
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
    expect_valid = 1'b0;
    next_valid = 1'b0;
    addr = '0;
    wdata = '0;
    drive_idle();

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
      case ($urandom_range(
          3, 0
      ))
        0: drive_idle();
        1: drive_write($urandom_range(DEPTH - 1, 0), random_word());
        default: drive_read($urandom_range(DEPTH - 1, 0));
      endcase
      check_read();
    end

    @(negedge i_clk);
    drive_idle();
    check_read();
    $display("%s: done, %0d passed, %0d failed", NAME, o_passed, o_failed);
    o_done = 1'b1;
  end

endmodule

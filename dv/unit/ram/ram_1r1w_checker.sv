// Two-port RAM checker

module ram_1r1w_checker #(
    parameter string NAME = "ram_1r1w",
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

  logic we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic re;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  logic expect_valid;
  logic [WIDTH-1:0] expected;
  int expected_addr;
  logic next_valid;
  logic [WIDTH-1:0] next_expected;
  int next_addr;
  int collisions;

  tct_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // Compare the read register, which holds between reads, with the model while the next access is
  // driven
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

  // Take the read from the model before the write, so a collision expects the old data
  task automatic drive(logic write, int write_address, logic read, int read_address);
    we = write;
    waddr = ADDR_WIDTH'(write_address);
    wdata = random_word();
    re = read;
    raddr = ADDR_WIDTH'(read_address);
    if (read) begin
      next_expected = model[read_address];
      next_addr = read_address;
      next_valid = 1'b1;
      if (write && write_address == read_address) begin
        collisions++;
      end
    end
    if (write) begin
      model[write_address] = wdata;
    end
  endtask

  initial begin
    int write_address;
    int read_address;

    void'($urandom(SEED));
    o_passed = 0;
    o_failed = 0;
    o_done = 1'b0;
    expect_valid = 1'b0;
    next_valid = 1'b0;
    collisions = 0;
    drive(1'b0, 0, 1'b0, 0);

    // Fill every address
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge i_clk);
      drive(1'b1, address, 1'b0, 0);
      check_read();
    end

    // Read every address back while it is rewritten
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge i_clk);
      drive(1'b1, address, 1'b1, address);
      check_read();
    end

    // Random traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      if (cycle % REPORT_EVERY == 0) begin
        $display("%s: cycle %0d of %0d, %0d passed, %0d failed", NAME, cycle, CYCLES, o_passed,
                 o_failed);
      end
      write_address = $urandom_range(DEPTH - 1, 0);
      read_address  = ($urandom_range(3, 0) == 0) ? write_address : $urandom_range(DEPTH - 1, 0);
      drive($urandom_range(1, 0) == 1, write_address, $urandom_range(1, 0) == 1, read_address);
      check_read();
    end

    repeat (2) begin
      @(negedge i_clk);
      drive(1'b0, 0, 1'b0, 0);
      check_read();
    end
    $display("%s: done, %0d passed, %0d failed, %0d read-write collisions", NAME, o_passed,
             o_failed, collisions);
    o_done = 1'b1;
  end

endmodule

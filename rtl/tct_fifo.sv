// Synchronous FIFO

module tct_fifo #(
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

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam logic [ADDR_WIDTH-1:0] LAST_ADDR = ADDR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic                   push;
  logic                   pop;
  logic                   fetch;
  logic [ ADDR_WIDTH-1:0] write_addr_r;
  logic [ ADDR_WIDTH-1:0] write_addr_nxt;
  logic [ ADDR_WIDTH-1:0] read_addr_r;
  logic [ ADDR_WIDTH-1:0] read_addr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic [COUNT_WIDTH-1:0] stored_r;
  logic [COUNT_WIDTH-1:0] stored_nxt;
  logic                   head_valid_r;
  logic                   head_valid_nxt;
  logic                   full_r;
  logic                   full_nxt;

  // An entry spends three cycles from push to pop, so fewer entries cannot sustain one per cycle
  if (DEPTH < 3) begin : g_depth_check
    $error("tct_fifo: DEPTH %0d is below the minimum of 3", DEPTH);
  end

  // Handshakes
  assign push  = i_push_valid && o_push_ready;
  assign pop   = o_pop_valid && i_pop_ready;

  // The head entry waits in the RAM read register, which holds between reads. An entry pushed into
  // an empty FIFO therefore appears on the pop side two cycles later.
  assign fetch = (stored_r != '0) && (!head_valid_r || pop);

  // Next state
  always_comb begin
    write_addr_nxt = write_addr_r;
    if (push) begin
      write_addr_nxt = (write_addr_r == LAST_ADDR) ? '0 : write_addr_r + 1'b1;
    end

    read_addr_nxt = read_addr_r;
    if (fetch) begin
      read_addr_nxt = (read_addr_r == LAST_ADDR) ? '0 : read_addr_r + 1'b1;
    end

    count_nxt = count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    stored_nxt = stored_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(fetch);
    head_valid_nxt = fetch || (head_valid_r && !pop);
    full_nxt = count_nxt == FULL_COUNT;
  end

  // State registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_addr_r <= '0;
      read_addr_r <= '0;
      count_r <= '0;
      stored_r <= '0;
      head_valid_r <= 1'b0;
      full_r <= 1'b0;
    end else begin
      write_addr_r <= write_addr_nxt;
      read_addr_r <= read_addr_nxt;
      count_r <= count_nxt;
      stored_r <= stored_nxt;
      head_valid_r <= head_valid_nxt;
      full_r <= full_nxt;
    end
  end

  // Storage
  tct_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (push),
      .i_waddr(write_addr_r),
      .i_wdata(i_push_data),
      .i_re   (fetch),
      .i_raddr(read_addr_r),
      .o_rdata(o_pop_data)
  );

  // Outputs
  assign o_push_ready = i_rst_n && !full_r;
  assign o_pop_valid = i_rst_n && head_valid_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Handshake checks
  a_control_known :
  assert property (!$isunknown({i_push_valid, i_pop_ready}));

  a_push_not_full :
  assert property (push |-> count_r < FULL_COUNT);

  a_pop_not_empty :
  assert property (pop |-> count_r != '0);

  a_pop_stable :
  assert property (o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(o_pop_data));

  // Counter checks
  a_count_split :
  assert property (count_r == stored_r + COUNT_WIDTH'(head_valid_r));

  a_full_flag :
  assert property (full_r == (count_r == FULL_COUNT));

  // Leave the bound out where the counter cannot exceed it
  if (DEPTH < (1 << COUNT_WIDTH) - 1) begin : g_count_max
    a_count_max :
    assert property (count_r <= FULL_COUNT);
  end
`endif

endmodule

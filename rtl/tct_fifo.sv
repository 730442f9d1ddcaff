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

  // The file lists of the FIFO's own test leave tct_pkg out, so the RAM read latency is repeated
  // here. The unit test fails on every read if the two differ.
  localparam int READ_LATENCY = 3;

  // Head slots cover one RAM read in flight per cycle, so a head popped every cycle is refilled in
  // time. A FIFO no deeper than that keeps everything in the head.
  localparam int HEAD_DEPTH = (DEPTH < READ_LATENCY + 1) ? DEPTH : READ_LATENCY + 1;
  localparam int HEAD_COUNT_WIDTH = $clog2(HEAD_DEPTH + 1);
  localparam int RAM_DEPTH = DEPTH - HEAD_DEPTH;
  localparam int RAM_ADDR_WIDTH = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam logic [RAM_ADDR_WIDTH-1:0] LAST_ADDR = RAM_ADDR_WIDTH'((RAM_DEPTH > 0) ? RAM_DEPTH - 1 : 0);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);
  localparam logic [HEAD_COUNT_WIDTH-1:0] HEAD_FULL = HEAD_COUNT_WIDTH'(HEAD_DEPTH);

  logic                        push;
  logic                        pop;
  logic                        head_room;
  logic                        bypass;
  logic                        ram_push;
  logic                        fetch;
  logic                        returned;
  logic [    READ_LATENCY-1:0] return_r;
  logic [           WIDTH-1:0] ram_rdata;
  logic [     COUNT_WIDTH-1:0] count_r;
  logic [     COUNT_WIDTH-1:0] count_nxt;
  logic [     COUNT_WIDTH-1:0] stored_r;
  logic [     COUNT_WIDTH-1:0] stored_nxt;
  logic [HEAD_COUNT_WIDTH-1:0] head_count_r;
  logic [HEAD_COUNT_WIDTH-1:0] head_count_nxt;
  logic                        full_r;
  logic [           WIDTH-1:0] head_data_r     [HEAD_DEPTH];
  logic [           WIDTH-1:0] head_data_nxt   [HEAD_DEPTH];
  logic [      HEAD_DEPTH-1:0] head_filled_r;
  logic [      HEAD_DEPTH-1:0] head_filled_nxt;

  // One entry cannot take a push in the cycle it is popped, so it would halve the rate
  if (DEPTH < 2) begin : g_depth_check
    $error("tct_fifo: DEPTH %0d is below the minimum of 2", DEPTH);
  end

  // Handshakes
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // Route a push past the RAM while the RAM holds nothing. A head slot is taken when a read is
  // requested, so data returns to its place in order while later pushes go past it. No read is
  // requested in reset, where the state may still be random.
  assign head_room = (head_count_r != HEAD_FULL) || pop;
  assign bypass = push && (stored_r == '0) && head_room;
  assign ram_push = push && !bypass;
  assign fetch = i_rst_n && (stored_r != '0) && head_room;
  assign returned = return_r[READ_LATENCY-1];

  // Count the entries
  always_comb begin
    count_nxt = count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    stored_nxt = stored_r + COUNT_WIDTH'(ram_push) - COUNT_WIDTH'(fetch);
    head_count_nxt = head_count_r + HEAD_COUNT_WIDTH'(bypass || fetch) - HEAD_COUNT_WIDTH'(pop);
  end

  // Shift the head on a pop, then fill the oldest slot still waiting for its read and the slot
  // after the last one taken
  always_comb begin
    logic [HEAD_DEPTH-1:0] waiting;
    logic                  filled_below;
    for (int slot = 0; slot < HEAD_DEPTH; slot++) begin
      if (pop && (slot + 1 < HEAD_DEPTH)) begin
        head_data_nxt[slot]   = head_data_r[slot+1];
        head_filled_nxt[slot] = head_filled_r[slot+1];
      end else if (pop) begin
        head_data_nxt[slot]   = head_data_r[slot];
        head_filled_nxt[slot] = 1'b0;
      end else begin
        head_data_nxt[slot]   = head_data_r[slot];
        head_filled_nxt[slot] = head_filled_r[slot];
      end
    end

    filled_below = 1'b1;
    for (int slot = 0; slot < HEAD_DEPTH; slot++) begin
      waiting[slot] = filled_below && !head_filled_nxt[slot];
      filled_below  = filled_below && head_filled_nxt[slot];
    end

    for (int slot = 0; slot < HEAD_DEPTH; slot++) begin
      if (returned && waiting[slot]) begin
        head_data_nxt[slot]   = ram_rdata;
        head_filled_nxt[slot] = 1'b1;
      end
      if (bypass && (HEAD_COUNT_WIDTH'(slot) == head_count_r - HEAD_COUNT_WIDTH'(pop))) begin
        head_data_nxt[slot]   = i_push_data;
        head_filled_nxt[slot] = 1'b1;
      end
    end
  end

  // State registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      stored_r <= '0;
      head_count_r <= '0;
      head_filled_r <= '0;
      return_r <= '0;
      full_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      stored_r <= stored_nxt;
      head_count_r <= head_count_nxt;
      head_filled_r <= head_filled_nxt;
      return_r <= {return_r[READ_LATENCY-2:0], fetch};
      full_r <= count_nxt == FULL_COUNT;
    end
  end

  always_ff @(posedge i_clk) begin
    head_data_r <= head_data_nxt;
  end

  // Storage behind the head
  if (RAM_DEPTH > 0) begin : g_ram
    logic [RAM_ADDR_WIDTH-1:0] write_addr_r;
    logic [RAM_ADDR_WIDTH-1:0] read_addr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_addr_r <= '0;
        read_addr_r  <= '0;
      end else begin
        if (ram_push) begin
          write_addr_r <= (write_addr_r == LAST_ADDR) ? '0 : write_addr_r + 1'b1;
        end
        if (fetch) begin
          read_addr_r <= (read_addr_r == LAST_ADDR) ? '0 : read_addr_r + 1'b1;
        end
      end
    end

    tct_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (ram_push),
        .i_waddr(write_addr_r),
        .i_wdata(i_push_data),
        .i_re   (fetch),
        .i_raddr(read_addr_r),
        .o_rdata(ram_rdata)
    );
  end else begin : g_head_only
    assign ram_rdata = '0;
  end

  // Outputs
  assign o_push_ready = i_rst_n && !full_r;
  assign o_pop_valid = i_rst_n && head_filled_r[0];
  assign o_pop_data = head_data_r[0];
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
  assert property (count_r == stored_r + COUNT_WIDTH'(head_count_r));

  a_full_flag :
  assert property (full_r == (count_r == FULL_COUNT));

  // Leave the bound out where the counter cannot exceed it
  if (DEPTH < (1 << COUNT_WIDTH) - 1) begin : g_count_max
    a_count_max :
    assert property (count_r <= FULL_COUNT);
  end

  // The RAM holds entries only behind a full head, which keeps the head ahead of its reads
  a_head_full_while_stored :
  assert property (stored_r != '0 |-> head_count_r == HEAD_FULL);

  a_head_count_max :
  assert property (head_count_r <= HEAD_FULL);

  // Slots taken are the filled ones and the reads in flight
  a_head_slots :
  assert property (int'(head_count_r) == $countones(head_filled_r) + $countones(return_r));
`endif

endmodule

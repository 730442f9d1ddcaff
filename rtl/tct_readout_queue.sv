// L1 accept queue

module tct_readout_queue
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Accepts
    input  logic   i_l1a_valid,
    input  frame_t i_l1a_frame,
    output logic   o_drop,
    output logic   o_busy,

    // Writer position, row writes and window
    input logic                  i_written_valid,
    input frame_t                i_written_frame,
    input logic                  i_row_we,
    input frame_t                i_row_frame,
    input logic   [WINDOW_W-1:0] i_after,
    input logic                  i_after_switched,

    // Head, taken by the reader
    output logic   o_head_valid,
    output logic   o_head_ready,
    output frame_t o_head_frame,
    output logic   o_head_expired,
    input  logic   i_pop
);

  localparam int SLOT_W = (L1A_DEPTH > 1) ? $clog2(L1A_DEPTH) : 1;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(L1A_DEPTH - 1);
  localparam logic [L1A_COUNT_W-1:0] FULL_COUNT = L1A_COUNT_W'(L1A_DEPTH);
  localparam int RUN_W = $clog2(INDEX_FRAMES + 1);
  localparam logic [RUN_W-1:0] FULL_RUN = RUN_W'(INDEX_FRAMES);

  frame_t [  L1A_DEPTH-1:0] frame_r;
  logic   [  L1A_DEPTH-1:0] written_r;
  logic   [  L1A_DEPTH-1:0] written_nxt;
  logic   [  L1A_DEPTH-1:0] expired_r;
  logic   [  L1A_DEPTH-1:0] expired_nxt;
  logic   [     SLOT_W-1:0] head_r;
  logic   [     SLOT_W-1:0] tail_r;
  logic   [L1A_COUNT_W-1:0] count_r;
  logic   [      RUN_W-1:0] run_r;
  frame_t                   write_step;
  logic                     rows_replaced;
  logic                     full;
  logic                     push;
  logic                     pop;

  // Drop at a full queue, even in the cycle an entry leaves
  assign full = count_r == FULL_COUNT;
  assign push = i_l1a_valid && !full;
  assign pop  = i_pop && o_head_valid && o_head_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        tail_r <= (tail_r == LAST_SLOT) ? '0 : tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= (head_r == LAST_SLOT) ? '0 : head_r + 1'b1;
      end
      count_r <= count_r + L1A_COUNT_W'(push) - L1A_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      frame_r[tail_r] <= i_l1a_frame;
    end
  end

  // Count the frames written without a gap up to the last write. A lowered ALIGN_DELAY moves the
  // writer's frame past rows that it never writes, so the frame alone does not show that a row
  // was written again.
  assign write_step = i_row_frame - i_written_frame;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else if (i_row_we) begin
      if (!i_written_valid || (write_step != FRAME_W'(1))) begin
        run_r <= RUN_W'(1);
      end else if (run_r != FULL_RUN) begin
        run_r <= run_r + 1'b1;
      end
    end
  end

  assign rows_replaced = run_r == FULL_RUN;

  // Age every entry against the writer each cycle. Both states are sticky, so a lag that later
  // wraps the 16-bit frame number never clears them. A new AFTER re-evaluates the written state.
  always_comb begin
    for (int slot = 0; slot < L1A_DEPTH; slot++) begin
      frame_t lag;
      logic   behind;
      lag = i_written_frame - frame_r[slot];
      behind = i_written_valid && !lag[FRAME_W-1];
      written_nxt[slot] = (written_r[slot] && !i_after_switched) ||
          (behind && (lag >= FRAME_W'(i_after)));
      expired_nxt[slot] = expired_r[slot] || (behind && (lag >= FRAME_W'(ALIAS_LAG))) ||
          (behind && rows_replaced && (lag >= FRAME_W'(EXPIRE_LAG)));
      if (push && (tail_r == SLOT_W'(slot))) begin
        written_nxt[slot] = 1'b0;
        expired_nxt[slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      expired_r <= '0;
    end else begin
      written_r <= written_nxt;
      expired_r <= expired_nxt;
    end
  end

  // Outputs
  assign o_drop = i_rst_n && i_l1a_valid && full;
  assign o_busy = i_rst_n && (count_r >= L1A_COUNT_W'(BUSY_LEVEL));
  assign o_head_valid = count_r != '0;
  assign o_head_ready = expired_r[head_r] || (written_r[head_r] && !i_after_switched);
  assign o_head_frame = frame_r[head_r];
  assign o_head_expired = expired_r[head_r];

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_accept_known :
  assert property (!$isunknown(i_l1a_valid));

  // Queue bounds
  a_count_max :
  assert property (count_r <= FULL_COUNT);

  a_pop_ready :
  assert property (i_pop |-> o_head_valid && o_head_ready);

  a_run_max :
  assert property (run_r <= FULL_RUN);

  a_slots_used :
  assert property (int'(count_r) % L1A_DEPTH ==
      (int'(tail_r) - int'(head_r) + L1A_DEPTH) % L1A_DEPTH);

  // The head is served only once its window is written or gone
  frame_t head_margin;
  assign head_margin = i_written_frame - o_head_frame - FRAME_W'(i_after);

  a_head_written :
  assert property (o_head_valid && o_head_ready && !o_head_expired |->
      i_written_valid && !head_margin[FRAME_W-1]);
`endif

endmodule

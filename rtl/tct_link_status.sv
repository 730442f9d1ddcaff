// Link frame states

module tct_link_status
  import tct_pkg::*;
#(
    localparam int SLOTS = 1 << LFRAME_W
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [LFRAME_W-1:0] i_slot,
    input  logic                i_in_time,
    input  logic                i_closes,
    input  logic                i_mark,
    input  logic [   SLOTS-1:0] i_clear_slots,
    input  logic                i_cut,
    input  logic [   SLOTS-1:0] i_cut_slots,
    input  logic                i_rel_valid,
    input  logic [LFRAME_W-1:0] i_rel_slot,
    output logic                o_missing,
    output logic                o_incomplete
);

  // A frame is indexed by its low bits. The slots cover every frame from the oldest not yet released
  // to the last one that a record can mark, also while a lowered delay makes the checker run ahead.
  typedef enum logic [1:0] {
    FRAME_NONE   = 2'd0,
    FRAME_OPEN   = 2'd1,
    FRAME_CLOSED = 2'd2,
    FRAME_MARKED = 2'd3
  } frame_state_e;

  frame_state_e [SLOTS-1:0] state_r;
  frame_state_e [SLOTS-1:0] state_nxt;
  frame_state_e [SLOTS-1:0] kept;
  frame_state_e             rel_state;
  logic                     missing_r;
  logic                     incomplete_r;

  // Clear released and passed frames, and mark the frames of a realignment
  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      kept[index] = state_r[index];
      if (i_clear_slots[index]) begin
        kept[index] = FRAME_NONE;
      end else if (i_cut && i_cut_slots[index]
          && ((state_r[index] == FRAME_OPEN) || (state_r[index] == FRAME_CLOSED))) begin
        kept[index] = FRAME_MARKED;
      end
    end
  end

  // Apply the record of this cycle
  always_comb begin
    state_nxt = kept;
    if (i_mark || (kept[i_slot] == FRAME_MARKED)) begin
      if (i_mark || i_in_time) begin
        state_nxt[i_slot] = FRAME_MARKED;
      end
    end else if (i_in_time) begin
      state_nxt[i_slot] = (i_closes || (kept[i_slot] == FRAME_CLOSED)) ? FRAME_CLOSED : FRAME_OPEN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {SLOTS{FRAME_NONE}};
    end else begin
      state_r <= state_nxt;
    end
  end

  // Judge the released frame
  assign rel_state = state_r[i_rel_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      missing_r <= 1'b0;
      incomplete_r <= 1'b0;
    end else begin
      missing_r <= i_rel_valid && (rel_state == FRAME_NONE);
      incomplete_r <= i_rel_valid && ((rel_state == FRAME_OPEN) || (rel_state == FRAME_MARKED));
    end
  end

  assign o_missing = missing_r;
  assign o_incomplete = incomplete_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // A record never lands on a slot that is being cleared or read for its release
  a_write_not_cleared :
  assert property (i_in_time || i_mark |-> !i_clear_slots[i_slot]);

  a_write_not_released :
  assert property (i_rel_valid && (i_in_time || i_mark) |-> i_slot != i_rel_slot);

  a_inputs_known :
  assert property (!$isunknown({i_in_time, i_mark, i_cut, i_rel_valid}));
`endif

endmodule

// Link arrival checker

module tct_link_checker
  import tct_pkg::*;
#(
    parameter bit HODO = 1'b0
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_link_valid,
    input  logic   [                 31:0] i_link_data,
    input  logic                           i_synced,
    input  frame_t                         i_open_frame,
    input  logic                           i_rel_valid,
    input  frame_t                         i_rel_frame,
    input  logic                           i_push_ready,
    output logic                           o_push_valid,
    output frame_t                         o_push_frame,
    output logic   [           KIND_W-1:0] o_push_kind,
    output logic                           o_push_bad,
    output logic                           o_push_last,
    output logic   [             CH_W-1:0] o_push_channel,
    output logic   [            RAW_W-1:0] o_push_value,
    output logic                           o_locked,
    output logic                           o_overflow_mark,
    output logic   [NUM_LINK_COUNTERS-1:0] o_events
);

  localparam logic [CH_W-1:0] AUX_CHANNEL_MAX = CH_W'(NUM_AUX - 1);

  link_rec_t                         record;
  logic                              is_sync;
  logic      [         LFRAME_W-1:0] step;
  frame_t                            extended;
  frame_t                            ahead;
  logic                              duplicate;
  logic                              late;
  logic                              lost;
  logic                              early;
  logic                              sync_expected;
  logic                              bad_kind;
  logic                              push;
  logic                              overflow_drop;

  logic                              locked_r;
  logic                              locked_nxt;
  frame_t                            current_r;
  frame_t                            current_nxt;
  logic                              current_last_r;
  logic                              current_last_nxt;
  logic                              range_open_r;
  logic                              range_open_nxt;
  frame_t                            range_first_r;
  frame_t                            range_first_nxt;
  frame_t                            range_last_r;
  frame_t                            range_last_nxt;
  frame_t                            range_from_first;
  frame_t                            range_to_last;
  logic                              range_holds_release;
  logic                              range_ends;
  frame_t                            range_growth;
  logic      [NUM_LINK_COUNTERS-1:0] events;

  assign record = link_rec_t'(i_link_data);
  assign is_sync = record.kind == KIND_SYNC;

  // Extend the frame from the link's own sequence
  assign step = record.frame - current_r[LFRAME_W-1:0];
  assign extended = current_r + FRAME_W'($signed(step));
  assign duplicate = step[LFRAME_W-1] || ((step == '0) && current_last_r);

  // Place the frame against the oldest open frame
  assign ahead = extended - i_open_frame;
  assign late = ahead[FRAME_W-1];
  assign lost = late && ($signed(ahead) < -$signed(FRAME_W'(LINK_LOST_LIMIT)));
  assign early = !late && (ahead >= FRAME_W'(LINK_EARLY_LIMIT));
  assign sync_expected = record.value == current_r + FRAME_W'(1);

  // Kinds that the reader drops as protocol errors
  always_comb begin
    unique case (record.kind)
      KIND_HIT: bad_kind = 1'b0;
      KIND_EMPTY: bad_kind = !record.last;
      KIND_AUX: bad_kind = !HODO || (record.channel > AUX_CHANNEL_MAX);
      default: bad_kind = 1'b1;
    endcase
  end

  // Classify and track the sequence
  always_comb begin
    events = '0;
    push = 1'b0;
    overflow_drop = 1'b0;
    locked_nxt = locked_r;
    current_nxt = current_r;
    current_last_nxt = current_last_r;

    if (i_link_valid) begin
      if (!i_synced || (!locked_r && !is_sync)) begin
        events[LCNT_UNLOCKED] = 1'b1;
      end else if (is_sync) begin
        // A sync record announces the next frame, so the one before it counts as closed
        if (!locked_r || !sync_expected) begin
          events[LCNT_PROTOCOL] = locked_r;
          locked_nxt = 1'b1;
          current_nxt = record.value - FRAME_W'(1);
          current_last_nxt = 1'b1;
        end
      end else if (duplicate) begin
        events[LCNT_DUPLICATE] = 1'b1;
      end else begin
        current_nxt = extended;
        current_last_nxt = record.last;
        if (late) begin
          events[LCNT_LATE] = 1'b1;
          locked_nxt = !lost;
        end else if (early) begin
          events[LCNT_PROTOCOL] = 1'b1;
        end else if (!i_push_ready) begin
          events[LCNT_OVERFLOW] = 1'b1;
          overflow_drop = 1'b1;
        end else begin
          push = 1'b1;
        end
      end
    end
  end

  // Track the overflow mark range, closed by the release of its last frame
  assign range_from_first = i_rel_frame - range_first_r;
  assign range_to_last = range_last_r - i_rel_frame;
  assign range_holds_release = range_open_r && !range_from_first[FRAME_W-1]
      && !range_to_last[FRAME_W-1];
  assign range_ends = i_rel_valid && range_open_r
      && (range_to_last[FRAME_W-1] || (range_to_last == '0));
  assign range_growth = extended - range_last_r;

  always_comb begin
    range_open_nxt  = range_open_r && !range_ends;
    range_first_nxt = range_first_r;
    range_last_nxt  = range_last_r;
    if (overflow_drop) begin
      if (!range_open_nxt) begin
        range_open_nxt  = 1'b1;
        range_first_nxt = extended;
        range_last_nxt  = extended;
      end else if (!range_growth[FRAME_W-1]) begin
        range_last_nxt = extended;
      end
    end
  end

  // Update the registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      current_r <= '0;
      current_last_r <= 1'b0;
      range_open_r <= 1'b0;
      range_first_r <= '0;
      range_last_r <= '0;
    end else begin
      locked_r <= locked_nxt;
      current_r <= current_nxt;
      current_last_r <= current_last_nxt;
      range_open_r <= range_open_nxt;
      range_first_r <= range_first_nxt;
      range_last_r <= range_last_nxt;
    end
  end

  // Drive the outputs
  assign o_push_valid = push;
  assign o_push_frame = extended;
  assign o_push_kind = record.kind;
  assign o_push_bad = bad_kind;
  assign o_push_last = record.last;
  assign o_push_channel = record.channel;
  assign o_push_value = record.value;
  assign o_locked = locked_r;
  assign o_overflow_mark = range_holds_release;
  assign o_events = events;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // The buffer is never pushed when full
  a_push_ready :
  assert property (push |-> i_push_ready);

  // Pushed frames lie in [R, R+128)
  a_push_range :
  assert property (push |-> !late && (ahead < FRAME_W'(LINK_EARLY_LIMIT)));

  a_extension_step :
  assert property (i_link_valid && locked_r && !is_sync |-> extended[LFRAME_W-1:0] == record.frame);

  a_one_event :
  assert property ($onehot0(events));

  a_unlocked_before_sync :
  assert property (!i_synced |-> !locked_r);

  a_range_order :
  assert property (range_open_r |-> $signed(range_last_r - range_first_r) >= 0);

  a_valid_known :
  assert property (!$isunknown(i_link_valid));

  a_data_known :
  assert property (i_link_valid |-> !$isunknown(i_link_data));
`endif

endmodule

// Link record checker

module tct_link_checker
  import tct_pkg::*;
#(
    parameter  bit HODO   = 1'b0,
    localparam int HELD_W = $clog2(LINK_BUF_DEPTH + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_link_valid,
    input  logic   [                 31:0] i_link_data,
    input  logic                           i_synced,
    input  frame_t                         i_write_open,
    input  logic                           i_commit_pending,
    input  frame_t                         i_commit_frame,
    input  logic                           i_enable,
    input  logic   [           HELD_W-1:0] i_freed,
    input  logic   [           HELD_W-1:0] i_flushed,
    output logic   [             CH_W-1:0] o_channel,
    output logic                           o_commit_record,
    output logic                           o_store,
    output logic                           o_store_aux,
    output logic   [         LFRAME_W-1:0] o_slot,
    output logic   [             CH_W-1:0] o_store_channel,
    output logic   [            RAW_W-1:0] o_store_value,
    output logic                           o_in_time,
    output logic                           o_closes,
    output logic                           o_mark,
    output logic                           o_locked,
    output logic   [NUM_LINK_COUNTERS-1:0] o_sequence_events,
    output logic   [NUM_LINK_COUNTERS-1:0] o_check_events
);

  localparam logic [CH_W-1:0] AUX_CHANNEL_MAX = CH_W'(NUM_AUX - 1);
  localparam int AUX_LINE_W = $clog2(NUM_AUX);

  // Frames below the release pointer at which the link's frame counts as stale
  localparam int STALE_LIMIT = 3 << (FRAME_W - 3);

  // Sequence stage
  link_rec_t                         record;
  logic                              is_sync;
  logic      [         LFRAME_W-1:0] step;
  frame_t                            extended;
  frame_t                            ahead;
  frame_t                            current_ahead;
  frame_t                            commit_gap;
  logic                              duplicate;
  logic                              lost;
  logic                              far;
  logic                              sync_expected;
  logic                              falls_stale;
  logic                              relock;
  logic                              pass;
  logic      [NUM_LINK_COUNTERS-1:0] sequence_events;

  logic                              locked_r;
  logic                              locked_nxt;
  frame_t                            current_r;
  frame_t                            current_nxt;
  logic                              current_last_r;
  logic                              current_last_nxt;
  logic                              current_stale_r;
  logic                              current_stale_nxt;

  // Classification stage
  logic                              check_valid_r;
  logic      [           KIND_W-1:0] check_kind_r;
  logic                              check_last_r;
  logic      [             CH_W-1:0] check_channel_r;
  logic      [            RAW_W-1:0] check_value_r;
  frame_t                            check_frame_r;
  logic                              check_late_r;
  logic                              check_early_r;
  logic                              check_commit_r;
  logic                              bad_kind;
  logic                              is_hit;
  logic                              is_aux;
  logic                              in_time;
  logic                              same_frame;
  logic                              channel_taken;
  logic                              new_run;
  frame_t                            stored_lead;
  logic                              revisit;
  frame_t                            seen_age;
  frame_t                            stored_age;
  logic                              full;
  logic                              store;
  logic                              mark;
  logic      [NUM_LINK_COUNTERS-1:0] check_events;
  logic      [       AUX_LINE_W-1:0] line;

  logic                              seen_valid_r;
  frame_t                            seen_frame_r;
  logic      [      CH_PER_LINK-1:0] seen_hit_r;
  logic      [          NUM_AUX-1:0] seen_aux_r;
  logic                              restart_r;
  logic                              revisit_r;
  logic                              stored_valid_r;
  frame_t                            stored_frame_r;
  logic      [           HELD_W-1:0] held_r;
  logic      [NUM_LINK_COUNTERS-1:0] sequence_events_r;
  logic      [NUM_LINK_COUNTERS-1:0] check_events_r;

  assign record = link_rec_t'(i_link_data);
  assign is_sync = record.kind == KIND_SYNC;

  // Extend the frame from the link's own sequence
  assign step = record.frame - current_r[LFRAME_W-1:0];
  assign extended = current_r + FRAME_W'($signed(step));
  assign duplicate = step[LFRAME_W-1] || ((step == '0) && current_last_r);

  // Place the frame against the release pointer at the buffer write
  assign current_ahead = current_r - i_write_open;
  assign ahead = current_ahead + FRAME_W'($signed(step));

  // A link that sends nothing leaves its frame behind. Once stale, every record it extends is lost,
  // so a flag keeps that answer after the 16-bit distance wraps to a frame far ahead.
  assign falls_stale = $signed(current_ahead) < -$signed(FRAME_W'(STALE_LIMIT));
  assign lost = current_stale_r || ($signed(ahead) < -$signed(FRAME_W'(LINK_LOST_LIMIT)));
  assign far = !current_stale_r && ($signed(ahead) >= $signed(FRAME_W'(LINK_FAR_LIMIT)));
  assign sync_expected = record.value == current_r + FRAME_W'(1);
  assign commit_gap = extended - i_commit_frame;

  // Check the lock and the sequence
  always_comb begin
    sequence_events = '0;
    pass = 1'b0;
    locked_nxt = locked_r;
    current_nxt = current_r;
    current_last_nxt = current_last_r;
    current_stale_nxt = current_stale_r || falls_stale;
    relock = 1'b0;

    if (i_link_valid) begin
      if (!i_synced || (!locked_r && !is_sync)) begin
        sequence_events[LCNT_UNLOCKED] = 1'b1;
      end else if (is_sync) begin
        // A sync record announces the next frame, so the one before it counts as closed
        if (!locked_r || !sync_expected || current_stale_r) begin
          sequence_events[LCNT_PROTOCOL] = locked_r;
          relock = 1'b1;
          locked_nxt = 1'b1;
          current_nxt = record.value - FRAME_W'(1);
          current_last_nxt = 1'b1;
          current_stale_nxt = 1'b0;
        end
      end else if (duplicate) begin
        sequence_events[LCNT_DUPLICATE] = 1'b1;
      end else if (far) begin
        sequence_events[LCNT_PROTOCOL] = 1'b1;
      end else begin
        current_nxt = extended;
        current_last_nxt = record.last;
        current_stale_nxt = 1'b0;
        if (lost) begin
          sequence_events[LCNT_LATE] = 1'b1;
          locked_nxt = 1'b0;
        end else begin
          pass = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      current_r <= '0;
      current_last_r <= 1'b0;
      current_stale_r <= 1'b0;
    end else begin
      locked_r <= locked_nxt;
      current_r <= current_nxt;
      current_last_r <= current_last_nxt;
      current_stale_r <= current_stale_nxt;
    end
  end

  // Hand the record to the classification stage with its place against the release pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r  <= 1'b0;
      check_late_r   <= 1'b0;
      check_early_r  <= 1'b0;
      check_commit_r <= 1'b0;
    end else begin
      check_valid_r  <= pass;
      check_late_r   <= ahead[FRAME_W-1];
      check_early_r  <= !ahead[FRAME_W-1] && (ahead > FRAME_W'(LINK_EARLY_LIMIT));
      check_commit_r <= i_commit_pending && !commit_gap[FRAME_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    check_kind_r <= record.kind;
    check_last_r <= record.last;
    check_channel_r <= record.channel;
    check_value_r <= record.value;
    check_frame_r <= extended;
  end

  // Kinds that are dropped as protocol errors
  always_comb begin
    unique case (check_kind_r)
      KIND_HIT: bad_kind = 1'b0;
      KIND_EMPTY: bad_kind = !check_last_r;
      KIND_AUX: bad_kind = !HODO || (check_channel_r > AUX_CHANNEL_MAX);
      default: bad_kind = 1'b1;
    endcase
  end

  assign is_hit = check_kind_r == KIND_HIT;
  assign is_aux = check_kind_r == KIND_AUX;
  assign in_time = check_valid_r && !check_late_r && !check_early_r;
  assign line = check_channel_r[AUX_LINE_W-1:0];

  // Look up the duplicates among the records stored in this visit of the frame
  assign same_frame = seen_valid_r && (seen_frame_r == check_frame_r);

  always_comb begin
    channel_taken = 1'b0;
    if (!new_run) begin
      if (is_hit) begin
        channel_taken = seen_hit_r[check_channel_r];
      end else begin
        for (int aux = 0; aux < NUM_AUX; aux++) begin
          if (line == AUX_LINE_W'(aux)) begin
            channel_taken = seen_aux_r[aux];
          end
        end
      end
    end
  end

  // Judge a run at its first record in time. It revisits its frame when the last frame stored is
  // at or beyond it, and keeps that until a record of another frame arrives.
  assign new_run = !same_frame || restart_r;
  assign stored_lead = stored_frame_r - check_frame_r;
  assign revisit = new_run ? stored_valid_r && !stored_lead[FRAME_W-1] : revisit_r;

  assign full = held_r >= HELD_W'(LINK_BUF_DEPTH);

  // Classify, the first check that applies decides
  always_comb begin
    check_events = '0;
    store = 1'b0;
    mark = 1'b0;
    if (check_valid_r) begin
      if (check_late_r) begin
        check_events[LCNT_LATE] = 1'b1;
      end else if (check_early_r) begin
        check_events[LCNT_PROTOCOL] = 1'b1;
        mark = 1'b1;
      end else if (bad_kind || (is_hit && !i_enable)) begin
        check_events[LCNT_PROTOCOL] = 1'b1;
      end else if ((is_hit || is_aux) && channel_taken) begin
        check_events[LCNT_DUPLICATE] = 1'b1;
      end else if ((is_hit || is_aux) && revisit) begin
        check_events[LCNT_DUPLICATE] = 1'b1;
        mark = 1'b1;
      end else if ((is_hit || is_aux) && full) begin
        check_events[LCNT_OVERFLOW] = 1'b1;
        mark = 1'b1;
      end else begin
        store = is_hit || is_aux;
      end
    end
  end

  // Forget the remembered frames once the release pointer passes them, because a quiet link
  // leaves them arbitrarily old and their 16-bit numbers would alias later frames
  assign seen_age   = i_write_open - seen_frame_r - FRAME_W'(1);
  assign stored_age = i_write_open - stored_frame_r - FRAME_W'(1);

  // Track the channels stored in the visit of the frame that arrived in time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_valid_r <= 1'b0;
      seen_frame_r <= '0;
      seen_hit_r   <= '0;
      seen_aux_r   <= '0;
      revisit_r    <= 1'b0;
    end else if (in_time) begin
      seen_valid_r <= 1'b1;
      seen_frame_r <= check_frame_r;
      revisit_r    <= revisit;
      if (new_run) begin
        seen_hit_r <= '0;
        seen_aux_r <= '0;
      end
      if (store && is_hit) begin
        seen_hit_r[check_channel_r] <= 1'b1;
      end
      for (int aux = 0; aux < NUM_AUX; aux++) begin
        if (store && is_aux && (line == AUX_LINE_W'(aux))) begin
          seen_aux_r[aux] <= 1'b1;
        end
      end
    end else if (!seen_age[FRAME_W-1]) begin
      seen_valid_r <= 1'b0;
    end
  end

  // Open a run at the first record in time after a lock or relock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= 1'b0;
    end else if (relock) begin
      restart_r <= 1'b1;
    end else if (in_time) begin
      restart_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_valid_r <= 1'b0;
      stored_frame_r <= '0;
    end else if (store) begin
      stored_valid_r <= 1'b1;
      stored_frame_r <= check_frame_r;
    end else if (!stored_age[FRAME_W-1]) begin
      stored_valid_r <= 1'b0;
    end
  end

  // Count the entries held or on their way to the buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + HELD_W'(store) - i_freed - i_flushed;
    end
  end

  // Register the events of both stages, which can fall on one counter in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sequence_events_r <= '0;
      check_events_r <= '0;
    end else begin
      sequence_events_r <= sequence_events;
      check_events_r <= check_events;
    end
  end

  // Drive the outputs
  assign o_channel = check_channel_r;
  assign o_commit_record = in_time && check_commit_r;
  assign o_store = store;
  assign o_store_aux = is_aux;
  assign o_slot = check_frame_r[LFRAME_W-1:0];
  assign o_store_channel = check_channel_r;
  assign o_store_value = check_value_r;
  assign o_in_time = in_time;
  assign o_closes = in_time && check_last_r;
  assign o_mark = mark;
  assign o_locked = locked_r;
  assign o_sequence_events = sequence_events_r;
  assign o_check_events = check_events_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_sequence_onehot :
  assert property ($onehot0(sequence_events));

  a_check_onehot :
  assert property ($onehot0(check_events));

  // Nothing is stored beyond the buffer
  a_held_bound :
  assert property (held_r <= HELD_W'(LINK_BUF_DEPTH));

  a_store_room :
  assert property (store |-> held_r < HELD_W'(LINK_BUF_DEPTH));

  // Entries go to the buffer in frame order
  a_store_order :
  assert property (store && stored_valid_r |-> $signed(check_frame_r - stored_frame_r) >= 0);

  // Remembered frames stay near the release pointer, so their 16-bit distances are exact
  a_stored_recent :
  assert property (stored_valid_r |-> $signed(stored_age) < $signed(FRAME_W'(LINK_LOST_LIMIT)));

  a_seen_recent :
  assert property (seen_valid_r |-> $signed(seen_age) < $signed(FRAME_W'(LINK_LOST_LIMIT)));

  a_free_held :
  assert property (i_freed + i_flushed <= held_r);

  // Records reach classification within the window of the release pointer
  a_check_window :
  assert property (check_valid_r |-> !(check_late_r && check_early_r));

  a_extension_step :
  assert property (i_link_valid && locked_r && !is_sync |-> extended[LFRAME_W-1:0] == record.frame);

  a_unlocked_before_sync :
  assert property (!i_synced |-> !locked_r);

  a_valid_known :
  assert property (!$isunknown({i_link_valid, check_valid_r}));

  a_data_known :
  assert property (i_link_valid |-> !$isunknown(i_link_data));
`endif

endmodule

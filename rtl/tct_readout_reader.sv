// Readout event reader

module tct_readout_reader
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase,

    // Accept queue head
    input  logic   i_head_valid,
    input  logic   i_head_ready,
    input  frame_t i_head_frame,
    input  logic   i_head_expired,
    output logic   o_pop,
    input  logic   i_l1a_drop,

    // Writer, with its row writes
    input logic i_row_we,
    input logic [INDEX_ADDR_W-1:0] i_row,
    input logic [INDEX_FRAMES-1:0] i_row_written,

    // Active window
    input logic [    WINDOW_W-1:0] i_before,
    input logic [    WINDOW_W-1:0] i_after,
    input logic [WORD_LIMIT_W-1:0] i_word_limit,

    // Ring reads, in phase 1
    output logic                             o_group_re,
    output logic         [ INDEX_ADDR_W-1:0] o_group_row,
    output logic         [GROUP_INDEX_W-1:0] o_group_index,
    input  group_t                           i_group,
    output logic                             o_index_re,
    output logic         [ INDEX_ADDR_W-1:0] o_index_addr,
    input  index_entry_t [              1:0] i_index_entry,

    // Event stream
    output logic        o_axis_tvalid,
    output logic [63:0] o_axis_tdata,
    output logic        o_axis_tlast,
    input  logic        i_axis_tready,

    // Event sent, with its trailer
    output logic o_event_done,
    output logic o_event_flagged
);

  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SPAN_DEPTH = 12;
  localparam int SPAN_COUNT_W = $clog2(SPAN_DEPTH + 1);
  localparam int SPAN_W = $bits(index_entry_t);
  // One rewrite mark per row offset, up to the widest window
  localparam int WINDOW_SLOTS = 1 << WINDOW_FRAMES_W;
  localparam int SLOTS = (INDEX_FRAMES < WINDOW_SLOTS) ? INDEX_FRAMES : WINDOW_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BODY,
    ST_MASK,
    ST_TRAILER
  } state_e;

  typedef enum logic [1:0] {
    ITEM_HEADER,
    ITEM_RECORD,
    ITEM_MASK,
    ITEM_TRAILER
  } item_e;

  state_e state_r;
  state_e state_nxt;

  // Event, latched at the start of service
  frame_t event_frame_r;
  logic [WINDOW_W-1:0] event_before_r;
  logic [WINDOW_W-1:0] event_after_r;
  logic [WORD_LIMIT_W-1:0] event_limit_r;
  logic event_dropped_r;
  logic [WORD_COUNT_W-1:0] event_number_r;
  logic event_lost_r;
  logic event_trunc_r;
  logic [WORD_LIMIT_W-1:0] records_r;
  logic drop_pending_r;
  logic start;

  // Rows written since the event started, by offset from the window's first row
  logic [INDEX_ADDR_W-1:0] first_row_r;
  logic [INDEX_ADDR_W-1:0] write_offset;
  logic [SLOTS-1:0] rewritten_r;
  logic [SLOT_W-1:0] scan_slot;
  logic [SLOT_W-1:0] current_slot;

  // Index scan
  frame_t scan_frame_r;
  frame_t scan_frame_nxt;
  logic [WINDOW_FRAMES_W-1:0] scan_left_r;
  logic scan_issue;
  logic scan_pair;
  logic [WINDOW_FRAMES_W-1:0] scan_step;
  logic [INDEX_READ_LATENCY-1:0] lookup_valid_r;
  logic [INDEX_READ_LATENCY-1:0] lookup_pair_r;
  frame_t [INDEX_READ_LATENCY-1:0] lookup_frame_r;
  logic [INDEX_READ_LATENCY-1:0][1:0] lookup_written_r;
  logic lookup_done;
  frame_t lookup_frame;
  logic [1:0] lookup_written;
  logic second_valid_r;
  frame_t second_frame_r;
  index_entry_t second_entry_r;
  logic second_written_r;
  logic check_written;
  logic check_valid;
  frame_t check_frame;
  index_entry_t check_entry;
  logic check_available;
  logic span_push;
  index_entry_t span_push_data;
  logic span_push_ready;
  logic span_pop_valid;
  logic span_pop;
  logic span_direct;
  logic span_take;
  index_entry_t span_next;
  logic [SPAN_W-1:0] span_pop_bits;
  index_entry_t span_pop_data;
  logic [SPAN_COUNT_W-1:0] span_count;
  logic span_space;
  logic scan_done;

  // Word reads
  logic current_valid_r;
  frame_t current_frame_r;
  logic [WORD_INDEX_W-1:0] current_word_r;
  logic [ROW_COUNT_W-1:0] current_left_r;
  logic group_loaded_r;
  logic row_intact;
  logic fetch;
  logic intact;
  logic limit_hit;
  logic word_step;
  logic word_read;
  logic current_done;
  logic body_done;

  // Item pipeline
  logic out_space;
  logic item_valid;
  item_e item_kind;
  record_t item_word;
  logic [MASK_INDEX_W-1:0] mask_index_r;
  logic mask_last;
  logic [GROUP_READ_LATENCY-1:0] stage_valid_r;
  item_e stage_kind_r[GROUP_READ_LATENCY];
  record_t [GROUP_READ_LATENCY-1:0] stage_word_r;
  logic [GROUP_READ_LATENCY-1:0][MASK_INDEX_W-1:0] stage_mask_index_r;
  logic [GROUP_READ_LATENCY-1:0][GROUP_OFFSET_W-1:0] stage_offset_r;
  logic out_valid;
  item_e out_kind;
  record_t out_item_word;
  logic [MASK_INDEX_W-1:0] out_mask_index;
  logic [GROUP_OFFSET_W-1:0] out_offset;
  record_t ring_word;
  record_t mask_word;
  record_t out_word;
  logic out_push_ready;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [RECORD_W:0] out_pop_data;
  logic [WORD_COUNT_W-1:0] word_count;

  // Room for every item in flight
  assign out_space = (int'(out_count) + $countones(stage_valid_r)) < OUT_DEPTH;
  assign span_space = (int'(span_count) + 2 * $countones(
      lookup_valid_r
  ) + int'(second_valid_r) + 2) <= SPAN_DEPTH;

  // Start an event once the head's window is written or gone
  assign start = (state_r == ST_IDLE) && i_head_valid && i_head_ready && out_space;
  assign o_pop = start;

  // Mark each row that the writer writes while the event is read. Its window was written before the
  // event started, so such a write replaces the window frame that the row held. The writer's frame
  // number is no measure of this, because it also steps over frames that are never written. A write
  // in the start cycle is left unmarked, because every index read of the event comes later and sees
  // it.
  assign write_offset = i_row - first_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      rewritten_r <= '0;
    end else if (i_row_we && (int'(write_offset) < SLOTS)) begin
      rewritten_r[SLOT_W'(write_offset)] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      first_row_r <= INDEX_ADDR_W'(scan_frame_nxt);
    end
  end

  // Scan the index two frames at a time, in the reader's phase. The index is banked by frame
  // parity, so one read returns a frame and the next one.
  assign scan_issue = (state_r == ST_BODY) && (scan_left_r != '0) && span_space && i_phase;
  assign scan_pair = scan_left_r != WINDOW_FRAMES_W'(1);
  assign scan_step = !scan_issue ? '0 : scan_pair ? WINDOW_FRAMES_W'(2) : WINDOW_FRAMES_W'(1);
  assign o_index_re = scan_issue;
  assign o_index_addr = scan_frame_r[INDEX_ADDR_W-1:0];

  // Follow each index read to its entries. A row counts as written when it was written since reset
  // and not since the event started. Both marks are taken with the read, which sees the index as of
  // the same writes.
  assign scan_slot = SLOT_W'(scan_frame_r) - SLOT_W'(first_row_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= '0;
      second_valid_r <= 1'b0;
    end else begin
      lookup_valid_r <= {lookup_valid_r[INDEX_READ_LATENCY-2:0], scan_issue};
      second_valid_r <= lookup_done && lookup_pair_r[INDEX_READ_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_frame_r <= {lookup_frame_r[INDEX_READ_LATENCY-2:0], scan_frame_r};
    lookup_pair_r <= {lookup_pair_r[INDEX_READ_LATENCY-2:0], scan_pair};
    lookup_written_r <= {
      lookup_written_r[INDEX_READ_LATENCY-2:0],
      i_row_written[INDEX_ADDR_W'(scan_frame_r[INDEX_ADDR_W-1:0]+1'b1)] &&
          !rewritten_r[SLOT_W'(scan_slot+1'b1)],
      i_row_written[scan_frame_r[INDEX_ADDR_W-1:0]] && !rewritten_r[scan_slot]
    };
    if (lookup_done) begin
      second_frame_r   <= lookup_frame + 1'b1;
      second_entry_r   <= i_index_entry[1];
      second_written_r <= lookup_written[1];
    end
  end

  assign lookup_done = lookup_valid_r[INDEX_READ_LATENCY-1];
  assign lookup_frame = lookup_frame_r[INDEX_READ_LATENCY-1];
  assign lookup_written = lookup_written_r[INDEX_READ_LATENCY-1];

  // Check the first frame of a read as its entry returns, then the second in the next cycle
  assign check_valid = lookup_done || second_valid_r;
  assign check_frame = lookup_done ? lookup_frame : second_frame_r;
  assign check_entry = lookup_done ? i_index_entry[0] : second_entry_r;
  assign check_written = lookup_done ? lookup_written[0] : second_written_r;

  // A frame is available when its row was written since reset and its entry still holds its
  // tag. No frame comparison with the first frame written is made, because it would wrap after
  // 2^15 frames.
  assign check_available = check_written && (check_entry.frame == check_frame);
  assign span_push = check_valid && check_available && (check_entry.count != '0);
  assign span_push_data = check_entry;

  tct_fifo #(
      .DEPTH(SPAN_DEPTH),
      .WIDTH(SPAN_W)
  ) u_span_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(span_push && !span_direct),
      .o_push_ready(span_push_ready),
      .i_push_data (span_push_data),
      .o_pop_valid (span_pop_valid),
      .i_pop_ready (span_pop),
      .o_pop_data  (span_pop_bits),
      .o_count     (span_count)
  );

  assign span_pop_data = span_pop_bits;
  assign scan_done = (scan_left_r == '0) && (lookup_valid_r == '0) && !second_valid_r;

  // Check every group against the writer as it is read. A row stays intact until the writer writes
  // it again. The RAM takes the row in the cycle after the request, before a write requested in
  // that cycle lands, so the data returned is the row checked here.
  assign current_slot = SLOT_W'(current_frame_r) - SLOT_W'(first_row_r);
  assign row_intact = !rewritten_r[current_slot];
  assign limit_hit = records_r == event_limit_r;
  assign word_step = (state_r == ST_BODY) && current_valid_r &&
      (limit_hit || (out_space && (group_loaded_r || i_phase)));
  assign fetch = word_step && !limit_hit && !group_loaded_r;
  assign intact = group_loaded_r || row_intact;
  assign word_read = word_step && !limit_hit && intact;
  assign current_done = word_step && (limit_hit || !intact || (current_left_r == ROW_COUNT_W'(1)));
  assign span_pop = span_pop_valid && (!current_valid_r || current_done);

  // Take a span straight from the check when the queue is empty, to save its latency at the start
  // of an event and between sparse frames
  assign span_direct = span_push && (span_count == '0) && (!current_valid_r || current_done);
  assign span_take = span_pop || span_direct;
  assign span_next = span_pop ? span_pop_data : span_push_data;
  // Move on to the masks with the last record, which reaches the mask before the first mask word
  assign body_done = scan_done && (span_count == '0) && (!current_valid_r || current_done);

  assign o_group_re = fetch && intact;
  assign o_group_row = current_frame_r[INDEX_ADDR_W-1:0];
  assign o_group_index = GROUP_INDEX_W'(current_word_r >> GROUP_OFFSET_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_valid_r <= 1'b0;
    end else if (span_take) begin
      current_valid_r <= 1'b1;
    end else if (current_done) begin
      current_valid_r <= 1'b0;
    end
  end

  // A group stays loaded until its last word is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_loaded_r <= 1'b0;
    end else if (span_take) begin
      group_loaded_r <= 1'b0;
    end else if (word_read) begin
      group_loaded_r <= current_word_r[GROUP_OFFSET_W-1:0] != GROUP_OFFSET_W'(GROUP_WORDS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (span_take) begin
      current_frame_r <= span_next.frame;
      current_word_r  <= '0;
      current_left_r  <= span_next.count;
    end else if (word_step) begin
      current_word_r <= current_word_r + 1'b1;
      current_left_r <= current_left_r - 1'b1;
    end
  end

  // Sequence the event
  assign mask_last = mask_index_r == MASK_INDEX_W'(MASK_WORDS - 1);

  always_comb begin
    state_nxt  = state_r;
    item_valid = 1'b0;
    item_kind  = ITEM_HEADER;
    item_word  = '0;
    unique case (state_r)
      ST_IDLE: begin
        if (start) begin
          state_nxt = ST_BODY;
          item_valid = 1'b1;
          item_word[63:55] = TYPE_HEADER;
          item_word[54] = drop_pending_r;
          item_word[47:32] = event_number_r;
          item_word[31:16] = i_head_frame;
          item_word[15:8] = 8'(i_before);
          item_word[7:0] = 8'(i_after);
        end
      end
      ST_BODY: begin
        item_valid = word_read;
        item_kind  = ITEM_RECORD;
        if (body_done) begin
          state_nxt = ST_MASK;
        end
      end
      ST_MASK: begin
        item_valid = out_space;
        item_kind  = ITEM_MASK;
        if (out_space && mask_last) begin
          state_nxt = ST_TRAILER;
        end
      end
      ST_TRAILER: begin
        item_valid = out_space;
        item_kind = ITEM_TRAILER;
        item_word[63:55] = TYPE_TRAILER;
        item_word[TRAILER_TRUNC_BIT] = event_trunc_r;
        item_word[TRAILER_LOST_BIT] = event_lost_r;
        item_word[TRAILER_DROPPED_BIT] = event_dropped_r;
        item_word[31:16] = event_frame_r;
        item_word[15:0] = word_count;
        if (out_space) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  assign word_count = WORD_COUNT_W'(records_r) + WORD_COUNT_W'(MASK_WORDS + 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      event_number_r <= '0;
      event_lost_r <= 1'b0;
      event_trunc_r <= 1'b0;
      records_r <= '0;
      drop_pending_r <= 1'b0;
      scan_left_r <= '0;
      mask_index_r <= '0;
    end else begin
      state_r <= state_nxt;
      drop_pending_r <= (drop_pending_r && !start) || i_l1a_drop;

      if (start) begin
        event_lost_r <= i_head_expired;
        event_trunc_r <= 1'b0;
        records_r <= '0;
      end else begin
        if ((check_valid && !check_available) || (word_step && !limit_hit && !intact)) begin
          event_lost_r <= 1'b1;
        end
        if (word_step && limit_hit) begin
          event_trunc_r <= 1'b1;
        end
        if (word_read) begin
          records_r <= records_r + 1'b1;
        end
      end

      if (start) begin
        event_number_r <= event_number_r + 1'b1;
        scan_left_r <= i_head_expired ? '0 :
            WINDOW_FRAMES_W'(i_before) + WINDOW_FRAMES_W'(i_after) + 1'b1;
      end else begin
        scan_left_r <= scan_left_r - scan_step;
      end

      if (state_r != ST_MASK || (out_space && mask_last)) begin
        mask_index_r <= '0;
      end else if (out_space) begin
        mask_index_r <= mask_index_r + 1'b1;
      end
    end
  end

  // Event state
  always_ff @(posedge i_clk) begin
    if (start) begin
      event_frame_r   <= i_head_frame;
      event_before_r  <= i_before;
      event_after_r   <= i_after;
      event_limit_r   <= i_word_limit;
      event_dropped_r <= drop_pending_r;
    end
  end

  // Start the scan at the first frame of the window, then step two frames a read
  always_comb begin
    scan_frame_nxt = scan_frame_r;
    if (start) begin
      scan_frame_nxt = i_head_frame - FRAME_W'(i_before);
    end else if (scan_issue) begin
      scan_frame_nxt = scan_frame_r + FRAME_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    scan_frame_r <= scan_frame_nxt;
  end

  // Item pipeline, matching the ring's group read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[GROUP_READ_LATENCY-2:0], item_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_valid) begin
      stage_kind_r[0] <= item_kind;
      stage_word_r[0] <= item_word;
      stage_mask_index_r[0] <= mask_index_r;
      stage_offset_r[0] <= current_word_r[GROUP_OFFSET_W-1:0];
    end
    for (int stage = 1; stage < GROUP_READ_LATENCY; stage++) begin
      if (stage_valid_r[stage-1]) begin
        stage_kind_r[stage] <= stage_kind_r[stage-1];
        stage_word_r[stage] <= stage_word_r[stage-1];
        stage_mask_index_r[stage] <= stage_mask_index_r[stage-1];
        stage_offset_r[stage] <= stage_offset_r[stage-1];
      end
    end
  end

  assign out_valid = stage_valid_r[GROUP_READ_LATENCY-1];
  assign out_kind = stage_kind_r[GROUP_READ_LATENCY-1];
  assign out_item_word = stage_word_r[GROUP_READ_LATENCY-1];
  assign out_mask_index = stage_mask_index_r[GROUP_READ_LATENCY-1];
  assign out_offset = stage_offset_r[GROUP_READ_LATENCY-1];
  assign ring_word = i_group[out_offset];

  // Channel mask of the cluster records sent
  tct_readout_mask u_mask (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(out_valid && (out_kind == ITEM_HEADER)),
      .i_cluster_valid(out_valid && (out_kind == ITEM_RECORD) && (ring_word[63:55] == TYPE_CLUSTER)),
      .i_yfield(ring_word[41:38]),
      .i_xfield(ring_word[37:32]),
      .i_word_index(out_mask_index),
      .o_word(mask_word)
  );

  always_comb begin
    unique case (out_kind)
      ITEM_RECORD: out_word = ring_word;
      ITEM_MASK: out_word = mask_word;
      default: out_word = out_item_word;
    endcase
  end

  // Output buffer, which holds the stream stable under backpressure
  tct_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(RECORD_W + 1)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_valid),
      .o_push_ready(out_push_ready),
      .i_push_data ({out_kind == ITEM_TRAILER, out_word}),
      .o_pop_valid (o_axis_tvalid),
      .i_pop_ready (i_axis_tready),
      .o_pop_data  (out_pop_data),
      .o_count     (out_count)
  );

  assign o_axis_tdata = out_pop_data[RECORD_W-1:0];
  // Hold tlast low between words, because the buffer data behind it is not reset
  assign o_axis_tlast = o_axis_tvalid && out_pop_data[RECORD_W];
  assign o_event_done = (state_r == ST_TRAILER) && out_space;
  assign o_event_flagged = event_trunc_r || event_lost_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Mask words stay within the mask
  a_mask_index :
  assert property (out_valid && (out_kind == ITEM_MASK) |-> int'(out_mask_index) < MASK_WORDS);

  // Stream held stable under backpressure
  a_stream_stable :
  assert property (o_axis_tvalid && !i_axis_tready |=> o_axis_tvalid && $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tlast
  ));

  a_out_room :
  assert property (out_valid |-> out_push_ready);

  a_span_room :
  assert property (span_push && !span_direct |-> span_push_ready);

  a_span_order :
  assert property (!(span_pop && span_direct));

  // The two frames of a read are checked in turn, never together
  a_check_one :
  assert property (!(lookup_done && second_valid_r));

  // A group is fetched at its first word, so no word is taken from a group that was not read
  a_group_start :
  assert property (o_group_re |-> current_word_r[GROUP_OFFSET_W-1:0] == '0);

  a_word_in_frame :
  assert property (word_step |-> current_left_r != '0);

  // Every record sent lies in its own event's window, in ring order. Each item carries its event's
  // window and frame through the group read, because the next event can start before the last
  // records of this one leave it.
  logic                                                 record_has_frame;
  frame_t                                               record_frame;
  frame_t                                               record_offset;
  frame_t                                               last_record_frame_r;
  frame_t                                               record_step;
  logic                                                 record_seen_r;
  frame_t [GROUP_READ_LATENCY-1:0]                      item_frame_r;
  frame_t [GROUP_READ_LATENCY-1:0]                      item_first_r;
  logic   [GROUP_READ_LATENCY-1:0][WINDOW_FRAMES_W-1:0] item_span_r;

  always_ff @(posedge i_clk) begin
    item_frame_r <= {item_frame_r[GROUP_READ_LATENCY-2:0], current_frame_r};
    item_first_r <= {
      item_first_r[GROUP_READ_LATENCY-2:0], event_frame_r - FRAME_W'(event_before_r)
    };
    item_span_r <= {
      item_span_r[GROUP_READ_LATENCY-2:0],
      WINDOW_FRAMES_W'(event_before_r) + WINDOW_FRAMES_W'(event_after_r)
    };
  end

  assign record_has_frame = (ring_word[63:55] == TYPE_CLUSTER) ||
      (ring_word[63:55] == TYPE_SINGLE) || (ring_word[63:55] == TYPE_PAIR) ||
      (ring_word[63:55] == TYPE_MULT) || (ring_word[63:55] == TYPE_CALIB);
  assign record_frame = (ring_word[63:55] == TYPE_CLUSTER) ? ring_word[29:14] : ring_word[15:0];
  assign record_offset = record_frame - item_first_r[GROUP_READ_LATENCY-1];
  assign record_step = record_frame - last_record_frame_r;

  // Restart the order with each header that leaves the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (out_valid && (out_kind == ITEM_HEADER))) begin
      record_seen_r <= 1'b0;
    end else if (out_valid && (out_kind == ITEM_RECORD) && record_has_frame) begin
      record_seen_r <= 1'b1;
      last_record_frame_r <= record_frame;
    end
  end

  a_record_in_window :
  assert property (out_valid && (out_kind == ITEM_RECORD) && record_has_frame
      |-> record_offset <= FRAME_W'(item_span_r[GROUP_READ_LATENCY-1]));

  a_records_in_order :
  assert property (out_valid && (out_kind == ITEM_RECORD) && record_has_frame
      && record_seen_r |-> !record_step[FRAME_W-1]);

  // Every record sent belongs to the frame whose row was read, so no overwritten row is sent
  a_record_of_row :
  assert property (out_valid && (out_kind == ITEM_RECORD) && record_has_frame
      |-> record_frame == item_frame_r[GROUP_READ_LATENCY-1]);

  // Events leave in order, with one header and one trailer each
  a_trailer_last :
  assert property (o_axis_tvalid && o_axis_tlast |-> o_axis_tdata[63:55] == TYPE_TRAILER);

  a_records_within_limit :
  assert property (records_r <= event_limit_r || state_r == ST_IDLE);

  a_header_sequence :
  assert property (start |=> event_number_r == $past(event_number_r) + 1'b1);
`endif

endmodule

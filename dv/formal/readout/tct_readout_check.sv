// Readout ring and reader proof harness

// The rules that the writer and reader keep are proved in their own task and assumed in the others
`ifdef TCT_PROOF_RULES
`define RULE_CHECK(name, expr) name : assert property (@(posedge i_clk) expr);
`else
`define RULE_CHECK(name, expr) name : assume property (@(posedge i_clk) expr);
`define TCT_PROOF_ORDER
`endif

module tct_readout_check
  import tct_pkg::*;
  import tct_readout_pkg::*;
  import tct_readout_check_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input frame_t                         i_sync_frame,
    input logic                           i_release,
    input logic                           i_sync_seen,
    input logic                           i_present,
    input logic         [FRAME_WORDS-1:0] i_word_valid,
    input logic                           i_l1a_valid,
    input logic         [            5:0] i_l1a_age,
    input logic                           i_axis_tready,
    input frame_t                         i_watch_frame,
    input logic                           i_watch_top,
    input logic         [            2:0] i_watch_slot,
    input group_t                         i_free_group,
    input index_entry_t [            1:0] i_free_index_entry
);

  typedef enum logic [1:0] {
    WORD_HEADER,
    WORD_RECORD,
    WORD_MASK,
    WORD_TRAILER
  } word_kind_e;

  logic                                                    started_r = 1'b0;
  logic                                                    phase_r;
  frame_t                                                  next_r;
  logic                                                    rel_valid;
  logic                                                    released_any_r;
  frame_t                                                  last_rel_r;
  logic                                                    requested_released_r;
  logic                                                    request_released;
  frame_t                                                  l1a_frame;

  // Gather outputs
  logic         [    GATHER_LATENCY-1:0]                   request_valid_r;
  frame_t       [    GATHER_LATENCY-1:0]                   request_frame_r;
  logic         [    GATHER_LATENCY-1:0]                   request_released_r;
  logic                                                    gather_valid;
  frame_t                                                  gather_frame;
  logic                                                    gather_released;
  record_t      [       FRAME_WORDS-1:0]                   gather_word;
  logic         [                   1:0][MAX_CLUSTERS-1:0] cluster_whole;

  // Writer to ring
  logic                                                    row_we;
  logic         [      INDEX_ADDR_W-1:0]                   row;
  logic         [        ROW_GROUPS-1:0]                   group_we;
  group_t       [        ROW_GROUPS-1:0]                   row_wdata;
  index_entry_t                                            index_wdata;
  logic                                                    step;
  frame_t                                                  step_frame;
  logic                                                    written_valid;
  frame_t                                                  written_frame;
  logic         [      INDEX_FRAMES-1:0]                   row_written;

  // Reader to ring
  logic                                                    group_re;
  logic         [      INDEX_ADDR_W-1:0]                   group_row;
  logic         [     GROUP_INDEX_W-1:0]                   group_index;
  group_t                                                  group_data;
  logic                                                    index_re;
  logic         [      INDEX_ADDR_W-1:0]                   index_addr;
  index_entry_t [                   1:0]                   index_entry;
  logic                                                    group_tracked;

  // Queue and reader
  logic                                                    drop;
  logic                                                    busy;
  logic                                                    head_valid;
  logic                                                    head_ready;
  frame_t                                                  head_frame;
  logic                                                    head_expired;
  logic                                                    pop;
  logic                                                    event_done;
  logic                                                    event_flagged;
  logic                                                    axis_tvalid;
  logic         [                  63:0]                   axis_tdata;
  logic                                                    axis_tlast;

  // Stream checks
  frame_t                                                  watch_frame_r;
  logic                                                    watch_top_r;
  logic         [                   2:0]                   watch_slot_r;
  logic                                                    watch_fed_r;
  logic                                                    watch_delivered;
  logic                                                    push;
  word_kind_e                                              push_kind;
  record_t                                                 push_word;
  frame_t                                                  push_frame;
  logic         [                   8:0]                   word_type;
  logic                                                    is_header;
  logic                                                    is_record;
  logic                                                    is_trailer;
  logic                                                    is_watch;
  record_t                                                 watch_word;
  frame_t                                                  record_frame;
  logic         [             KEY_W-1:0]                   record_key;
  logic                                                    in_event_r;
  frame_t                                                  event_frame_r;
  logic         [          WINDOW_W-1:0]                   before_r;
  logic         [          WINDOW_W-1:0]                   after_r;
  logic                                                    keyed_r;
  logic         [             KEY_W-1:0]                   last_key_r;
  logic         [                   1:0]                   watch_count_r;
  logic         [                   1:0]                   events_r;
  frame_t                                                  window_first;
  frame_t                                                  watch_offset;
  logic                                                    in_window;
  logic                                                    watch_in_window;
  frame_t                                                  key_step;
  frame_t       [GROUP_READ_LATENCY-1:0]                   item_frame_r;
  logic                                                    is_tracked;
  frame_t                                                  read_offset;
  frame_t                                                  last_read_offset_r;
  logic                                                    read_seen_r;

  // Reset in the first cycle, then run synchronized from frame S in phase 0
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r == i_rst_n);

`ifdef TCT_COVER_DIRECT
  // Start near the frame counter wrap, release every frame and take every word, so that the
  // covers are found within minutes. A trace of this harness is also one of the general harness.
  assume property (@(posedge i_clk) i_sync_frame == FRAME_W'(16'hfff8) && i_release
      && i_axis_tready);
`endif

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      phase_r <= 1'b0;
      next_r <= i_sync_frame;
      watch_frame_r <= i_watch_frame;
      watch_top_r <= i_watch_top;
      watch_slot_r <= i_watch_slot;
    end else begin
      phase_r <= !phase_r;
      if (rel_valid) begin
        next_r <= next_r + FRAME_W'(1);
      end
    end
  end

  // Release frames in order in phase 0, pausing where the alignment delay is raised
  assign rel_valid = started_r && !phase_r && i_release;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      released_any_r <= 1'b0;
    end else if (rel_valid) begin
      released_any_r <= 1'b1;
      last_rel_r <= next_r;
    end
  end

  // Stand in for the gather: frame F leaves a fixed time after the release of F + 30, with records
  // of its own frame at their places, clusters whole and packed, and no pair, multiplicity or
  // calibration record. Which records are present is free. The sync may lie up to 30 frames back,
  // so frames are requested unreleased until one is requested released, and released from then
  // on. This lets rows be written from the first release.
  assign request_released = requested_released_r || i_sync_seen;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      requested_released_r <= 1'b0;
    end else if (rel_valid && i_sync_seen) begin
      requested_released_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      request_valid_r <= '0;
    end else begin
      request_valid_r <= {request_valid_r[GATHER_LATENCY-2:0], rel_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    request_frame_r <= {request_frame_r[GATHER_LATENCY-2:0], next_r - FRAME_W'(WORD_READY_FRAMES)};
    request_released_r <= {request_released_r[GATHER_LATENCY-2:0], request_released};
  end

  assign gather_valid = request_valid_r[GATHER_LATENCY-1];
  assign gather_frame = request_frame_r[GATHER_LATENCY-1];
  assign gather_released = request_released_r[GATHER_LATENCY-1];

  for (genvar place = 0; place < FRAME_WORDS; place++) begin : g_place
    assign gather_word[place] = place_word(gather_frame, place);
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_slot
      localparam int PLACE = HALF_WORDS * half + CLUSTER_WORDS * slot;
      if (slot + 1 < MAX_CLUSTERS) begin : g_next
        assign cluster_whole[half][slot] = i_word_valid[PLACE+:CLUSTER_WORDS] == '0
            ? i_word_valid[PLACE+CLUSTER_WORDS] == 1'b0
            : i_word_valid[PLACE+:CLUSTER_WORDS] == '1;
      end else begin : g_last
        assign cluster_whole[half][slot] = i_word_valid[PLACE+:CLUSTER_WORDS] == '0
            || i_word_valid[PLACE+:CLUSTER_WORDS] == '1;
      end
    end
  end

  assume property (@(posedge i_clk) i_word_valid[FRAME_WORDS-1:PAIR_BASE] == '0 && &cluster_whole);

  tct_readout_writer u_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_phase         (phase_r),
      .i_frame_valid   (gather_valid),
      .i_frame         (gather_frame),
      .i_frame_present (i_present),
      .i_frame_released(gather_released),
      .i_word_valid    (i_word_valid),
      .i_word          (gather_word),
      .o_row_we        (row_we),
      .o_row           (row),
      .o_group_we      (group_we),
      .o_row_wdata     (row_wdata),
      .o_index_wdata   (index_wdata),
      .o_step          (step),
      .o_step_frame    (step_frame),
      .o_written_valid (written_valid),
      .o_written_frame (written_frame),
      .o_row_written   (row_written)
  );

  // Ring reduced to the row of the followed frame. Every other row, and its index entry, reads as a
  // free value.
  tct_readout_check_ring u_ring (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tracked_row     (watch_frame_r[INDEX_ADDR_W-1:0]),
      .i_row_we          (row_we),
      .i_row             (row),
      .i_group_we        (group_we),
      .i_row_wdata       (row_wdata),
      .i_index_wdata     (index_wdata),
      .i_group_re        (group_re),
      .i_group_row       (group_row),
      .i_group_index     (group_index),
      .i_free_group      (i_free_group),
      .o_group           (group_data),
      .o_group_tracked   (group_tracked),
      .i_index_re        (index_re),
      .i_index_addr      (index_addr),
      .i_free_index_entry(i_free_index_entry),
      .o_index_entry     (index_entry),
      .o_index_tracked   ()
  );

  // The writer and reader keep the rules under which the ring task matches the model to the ring
  `RULE_CHECK(a_ring_write_phase, !started_r || !row_we || !phase_r)

  `RULE_CHECK(a_ring_read_phase, !started_r || !(group_re || index_re) || phase_r)

  `RULE_CHECK(a_ring_groups_with_row, !started_r || group_we == '0 || row_we)

  `RULE_CHECK(a_ring_group_index, !started_r || !group_re || int'(group_index) < ROW_GROUPS)

  // Accept frames that have had their trigger word
  assign l1a_frame = last_rel_r - FRAME_W'(i_l1a_age);

  assume property (@(posedge i_clk) !i_l1a_valid || released_any_r);

  // No commit is made, so the reset window and word limit hold throughout
  tct_readout_queue u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_l1a_valid     (i_l1a_valid),
      .i_l1a_frame     (l1a_frame),
      .o_drop          (drop),
      .o_busy          (busy),
      .i_written_valid (written_valid),
      .i_written_frame (written_frame),
      .i_row_we        (row_we),
      .i_row_frame     (step_frame),
      .i_after         (WINDOW_W'(RESET_AFTER)),
      .i_after_switched(1'b0),
      .o_head_valid    (head_valid),
      .o_head_ready    (head_ready),
      .o_head_frame    (head_frame),
      .o_head_expired  (head_expired),
      .i_pop           (pop)
  );

  tct_readout_reader u_reader (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_phase        (phase_r),
      .i_head_valid   (head_valid),
      .i_head_ready   (head_ready),
      .i_head_frame   (head_frame),
      .i_head_expired (head_expired),
      .o_pop          (pop),
      .i_l1a_drop     (drop),
      .i_row_we       (row_we),
      .i_row          (row),
      .i_row_written  (row_written),
      .i_before       (WINDOW_W'(RESET_BEFORE)),
      .i_after        (WINDOW_W'(RESET_AFTER)),
      .i_word_limit   (WORD_LIMIT_W'(RESET_WORD_LIMIT)),
      .o_group_re     (group_re),
      .o_group_row    (group_row),
      .o_group_index  (group_index),
      .i_group        (group_data),
      .o_index_re     (index_re),
      .o_index_addr   (index_addr),
      .i_index_entry  (index_entry),
      .o_axis_tvalid  (axis_tvalid),
      .o_axis_tdata   (axis_tdata),
      .o_axis_tlast   (axis_tlast),
      .i_axis_tready  (i_axis_tready),
      .o_event_done   (event_done),
      .o_event_flagged(event_flagged)
  );

  // Note whether the followed record reached the writer in a released frame
  assign watch_delivered = gather_valid && gather_released && i_present
      && gather_frame == watch_frame_r && i_word_valid[watch_slot_r[2] ?
      single_place(
      watch_top_r
  ) : cluster_place(
      watch_top_r, watch_slot_r[1:0]
  )];

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_fed_r <= 1'b0;
    end else if (watch_delivered) begin
      watch_fed_r <= 1'b1;
    end
  end

  // Check the words as they enter the reader's output buffer, with the frame whose row the reader
  // read for each. The FIFO proof carries them through the buffer in order.
  always_ff @(posedge i_clk) begin
    item_frame_r <= {item_frame_r[GROUP_READ_LATENCY-2:0], u_reader.current_frame_r};
  end

  assign push = u_reader.out_valid;
  assign push_kind = word_kind_e'(2'(u_reader.out_kind));
  assign push_word = u_reader.out_word;
  assign push_frame = item_frame_r[GROUP_READ_LATENCY-1];

  // No word is offered to a full buffer
  `RULE_CHECK(a_out_room, !started_r || !push || u_reader.out_push_ready)

  // Take the event apart
  assign word_type = push_word[63:55];
  assign is_header = push && push_kind == WORD_HEADER;
  assign is_trailer = push && push_kind == WORD_TRAILER;
  assign is_tracked = push && push_kind == WORD_RECORD && group_tracked;
  assign is_record = is_tracked && (word_type == TYPE_CLUSTER || word_type == TYPE_SINGLE);
  assign record_frame = (word_type == TYPE_CLUSTER) ? push_word[29:14] : push_word[15:0];
  assign record_key = record_order(push_word);

  // Compare identity bits only, which are all that the ring task proves of a ring word
  assign watch_word = watch_slot_r[2] ? make_single(
      watch_frame_r, watch_top_r
  ) : make_cluster(
      watch_frame_r, watch_top_r, watch_slot_r[1:0]
  );
  assign is_watch = is_record && identity_bits(push_word) == identity_bits(watch_word);

  assign window_first = event_frame_r - FRAME_W'(before_r);
  assign read_offset = push_frame - window_first;
  assign in_window = read_offset <= FRAME_W'(before_r) + FRAME_W'(after_r);
  assign watch_offset = watch_frame_r - window_first;
  assign watch_in_window = watch_offset <= FRAME_W'(before_r) + FRAME_W'(after_r);
  assign key_step = record_key[KEY_W-1-:FRAME_W] - last_key_r[KEY_W-1-:FRAME_W];

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      in_event_r <= 1'b0;
      keyed_r <= 1'b0;
      read_seen_r <= 1'b0;
      watch_count_r <= '0;
      events_r <= '0;
    end else if (is_header) begin
      in_event_r <= 1'b1;
      event_frame_r <= push_word[31:16];
      before_r <= push_word[8+:WINDOW_W];
      after_r <= push_word[0+:WINDOW_W];
      keyed_r <= 1'b0;
      read_seen_r <= 1'b0;
      watch_count_r <= '0;
    end else if (is_trailer) begin
      in_event_r <= 1'b0;
      if (events_r != 2'd3) begin
        events_r <= events_r + 2'd1;
      end
    end else if (push && push_kind == WORD_RECORD) begin
      read_seen_r <= 1'b1;
      last_read_offset_r <= read_offset;
      if (is_record) begin
        keyed_r <= 1'b1;
        last_key_r <= record_key;
      end
      if (is_watch && watch_count_r != 2'd3) begin
        watch_count_r <= watch_count_r + 2'd1;
      end
    end
  end

`ifdef TCT_PROOF_ORDER
  // Headers, masks and trailers are where the reader put them
  a_word_kind :
  assert property (@(posedge i_clk) !started_r || !push
      || (push_kind == WORD_HEADER && word_type == TYPE_HEADER)
      || (push_kind == WORD_MASK && word_type == TYPE_MASK)
      || (push_kind == WORD_TRAILER && word_type == TYPE_TRAILER)
      || push_kind == WORD_RECORD);

  // Every ring word is read from a frame of the event's window, frames in order
  a_in_window :
  assert property (@(posedge i_clk) !started_r || !push || push_kind != WORD_RECORD
      || (in_event_r && in_window));

  a_frame_order :
  assert property (@(posedge i_clk) !started_r || !push || push_kind != WORD_RECORD
      || !read_seen_r || read_offset >= last_read_offset_r);

  // A word of the followed row is a record of the frame that was read
  a_row_frame :
  assert property (@(posedge i_clk) !started_r || !is_tracked || (word_type == TYPE_POSITION)
      || (word_type == TYPE_POLAR) || (is_record && record_frame == push_frame));

  // Records of the followed row leave in ring order, so none twice
  a_in_order :
  assert property (@(posedge i_clk) !started_r || !is_record || !keyed_r
      || (key_step == '0 ? record_key[KEY_W-FRAME_W-1:0] > last_key_r[KEY_W-FRAME_W-1:0]
      : !key_step[FRAME_W-1]));

  // A complete event holds the followed record exactly once when it lies in the window
  a_complete :
  assert property (@(posedge i_clk) !started_r || !is_trailer || push_word[TRAILER_TRUNC_BIT]
      || push_word[TRAILER_LOST_BIT] || !watch_fed_r || !watch_in_window || watch_count_r == 2'd1);

  // Invariants of the reader for induction. The items in the reader's pipeline are walked from the
  // oldest, from the harness's event state, as the harness will take them, and the frames still
  // to be read are ordered behind the last record walked.
  localparam int STAGES = GROUP_READ_LATENCY;
  localparam int SPAN_DEPTH = 12;
  localparam int OUT_DEPTH = 8;
  localparam frame_t WINDOW_LAST = FRAME_W'(RESET_BEFORE + RESET_AFTER);
  localparam frame_t SCAN_END = FRAME_W'(RESET_BEFORE + RESET_AFTER + 1);
  localparam logic [1:0] READER_IDLE = 2'd0;
  localparam logic [1:0] READER_BODY = 2'd1;

  word_kind_e   [            STAGES-1:0] stage_kind;
  record_t      [            STAGES-1:0] stage_word;
  logic                                  walk_ok;
  logic                                  walk_in_event;
  frame_t                                walk_frame;
  logic                                  walk_seen;
  frame_t                                walk_last;
  frame_t                                walk_offset;
  logic         [                   1:0] reader_state;
  logic                                  reading;
  frame_t                                reader_first;
  frame_t                                scan_offset;
  frame_t                                current_offset;
  frame_t                                second_offset;
  frame_t       [INDEX_READ_LATENCY-1:0] lookup_offset;
  frame_t       [INDEX_READ_LATENCY-1:0] lookup_end;
  logic         [                   3:0] span_count;
  frame_t       [        SPAN_DEPTH-1:0] span_offset;
  index_entry_t [        SPAN_DEPTH-1:0] span_entry;
  frame_t                                span_newest;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    assign stage_kind[stage] = word_kind_e'(2'(u_reader.stage_kind_r[stage]));
    assign stage_word[stage] = u_reader.stage_word_r[stage];
  end

  // Walk the pipeline from its oldest item
  always_comb begin
    walk_ok = 1'b1;
    walk_in_event = in_event_r;
    walk_frame = event_frame_r;
    walk_seen = read_seen_r;
    walk_last = last_read_offset_r;
    walk_offset = '0;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      if (u_reader.stage_valid_r[stage]) begin
        unique case (stage_kind[stage])
          WORD_HEADER: begin
            if (walk_in_event || stage_word[stage][63:55] != TYPE_HEADER
                || stage_word[stage][15:8] != 8'(RESET_BEFORE)
                || stage_word[stage][7:0] != 8'(RESET_AFTER)) begin
              walk_ok = 1'b0;
            end
            walk_in_event = 1'b1;
            walk_frame = stage_word[stage][31:16];
            walk_seen = 1'b0;
          end
          WORD_TRAILER: begin
            if (!walk_in_event || stage_word[stage][63:55] != TYPE_TRAILER) begin
              walk_ok = 1'b0;
            end
            walk_in_event = 1'b0;
          end
          WORD_RECORD: begin
            walk_offset = item_frame_r[stage] - (walk_frame - FRAME_W'(RESET_BEFORE));
            if (!walk_in_event || walk_offset > WINDOW_LAST
                || (walk_seen && walk_offset < walk_last)) begin
              walk_ok = 1'b0;
            end
            walk_seen = 1'b1;
            walk_last = walk_offset;
          end
          default: ;
        endcase
      end
    end
  end

  // Offsets of the frames still to be read, in the reader's window
  assign reader_state = 2'(u_reader.state_r);
  assign reading = reader_state == READER_BODY;
  assign reader_first = u_reader.event_frame_r - FRAME_W'(u_reader.event_before_r);
  assign scan_offset = u_reader.scan_frame_r - reader_first;
  assign current_offset = u_reader.current_frame_r - reader_first;
  assign second_offset = u_reader.second_frame_r - reader_first;
  assign span_count = u_reader.u_span_fifo.u_ideal.count_r;

  for (genvar stage = 0; stage < INDEX_READ_LATENCY; stage++) begin : g_lookup
    assign lookup_offset[stage] = u_reader.lookup_frame_r[stage] - reader_first;
    assign lookup_end[stage] = lookup_offset[stage]
        + (u_reader.lookup_pair_r[stage] ? FRAME_W'(2) : FRAME_W'(1));
  end

  assign span_newest = span_offset[span_count-4'd1];

  for (genvar slot = 0; slot < SPAN_DEPTH; slot++) begin : g_span
    assign span_entry[slot]  = u_reader.u_span_fifo.u_ideal.entry_r[slot];
    assign span_offset[slot] = span_entry[slot].frame - reader_first;
  end

  a_hold_walk :
  assert property (@(posedge i_clk) !started_r || (walk_ok
      && walk_in_event == (reader_state != READER_IDLE)
      && (reader_state == READER_IDLE || walk_frame == u_reader.event_frame_r)));

  a_hold_windows :
  assert property (@(posedge i_clk) !started_r
      || ((!in_event_r || (before_r == WINDOW_W'(RESET_BEFORE) && after_r == WINDOW_W'(RESET_AFTER)))
      && (reader_state == READER_IDLE || (u_reader.event_before_r == WINDOW_W'(RESET_BEFORE)
      && u_reader.event_after_r == WINDOW_W'(RESET_AFTER)))));

  a_hold_counts :
  assert property (@(posedge i_clk) !started_r || (span_count <= 4'(SPAN_DEPTH)
      && u_reader.u_out_fifo.u_ideal.count_r <= 4'(OUT_DEPTH)));

  a_hold_idle :
  assert property (@(posedge i_clk) !started_r || reading || (u_reader.scan_left_r == '0
      && u_reader.lookup_valid_r == '0 && !u_reader.second_valid_r && span_count == '0
      && !u_reader.current_valid_r));

  a_hold_scan :
  assert property (@(posedge i_clk) !started_r || !reading || (scan_offset <= SCAN_END + 1
      && (u_reader.scan_left_r == '0 || (scan_offset + FRAME_W'(u_reader.scan_left_r) == SCAN_END
      && !scan_offset[0])) && (!walk_seen || walk_last < scan_offset)));

  // Lookups, then the second frame of a read, then queued spans, then the span being read, and
  // behind them the last record walked
  for (genvar stage = 0; stage < INDEX_READ_LATENCY; stage++) begin : g_lookup_hold
    a_hold_lookup :
    assert property (@(posedge i_clk) !started_r || !reading || !u_reader.lookup_valid_r[stage]
        || (lookup_offset[stage] <= WINDOW_LAST && lookup_end[stage] <= SCAN_END
        && lookup_end[stage] <= scan_offset
        && (stage == 0 || !u_reader.lookup_valid_r[stage > 0 ? stage - 1 : 0]
        || lookup_end[stage] <= lookup_offset[stage > 0 ? stage - 1 : 0])
        && (!u_reader.second_valid_r || second_offset < lookup_offset[stage])
        && (!u_reader.current_valid_r || current_offset < lookup_offset[stage])
        && (span_count == '0 || span_newest < lookup_offset[stage])
        && (!walk_seen || walk_last <= lookup_offset[stage])));
  end

  a_hold_second :
  assert property (@(posedge i_clk) !started_r || !reading || !u_reader.second_valid_r
      || (second_offset <= WINDOW_LAST && second_offset < scan_offset
      && (!u_reader.current_valid_r || current_offset < second_offset)
      && (!walk_seen || walk_last <= second_offset)));

  for (genvar slot = 0; slot < SPAN_DEPTH; slot++) begin : g_span_hold
    a_hold_span :
    assert property (@(posedge i_clk) !started_r || !reading || span_count <= 4'(slot)
        || (span_offset[slot] <= WINDOW_LAST && span_offset[slot] < scan_offset
        && (slot == 0 || span_offset[slot > 0 ? slot - 1 : 0] < span_offset[slot])
        && (!u_reader.second_valid_r || span_offset[slot] < second_offset)
        && (!u_reader.current_valid_r || current_offset < span_offset[slot])
        && (!walk_seen || walk_last <= span_offset[slot])));
  end

  a_hold_current :
  assert property (@(posedge i_clk) !started_r || !reading || !u_reader.current_valid_r
      || (current_offset <= WINDOW_LAST && current_offset < scan_offset
      && (!walk_seen || walk_last <= current_offset)));

  // Invariants of the writer, the model ring and the reader's group reads for induction. A frame's
  // row holds records of that frame only, until the writer writes the row again, and every group
  // read in flight is followed by the frame, first word and word count it was read for.
  logic                                      ranking;
  logic                                      write_busy;
  frame_t                                    rank_expected;
  logic   [FRAME_WORDS-1:0][ROW_COUNT_W-1:0] rank_prefix;
  logic   [ROW_COUNT_W-1:0]                  rank_total;
  logic                                      tracked_written;
  logic                                      tracked_rewritten;
  frame_t [            2:0]                  group_frame_r;
  logic   [            2:0][            7:0] group_base_r;
  logic   [            2:0][            7:0] group_end_r;
  logic   [            7:0]                  current_end;
  logic   [            2:0]                  group_known_r;

  function automatic logic of_frame(input record_t word, input frame_t frame);
    return word[63:55] == TYPE_POSITION || word[63:55] == TYPE_POLAR
        || (word[63:55] == TYPE_CLUSTER && word[29:14] == frame)
        || (word[63:55] == TYPE_SINGLE && word[15:0] == frame);
  endfunction

  function automatic logic [ROW_GROUPS-1:0] groups_of(input logic [ROW_COUNT_W-1:0] count);
    for (int group = 0; group < ROW_GROUPS; group++) begin
      groups_of[group] = count > ROW_COUNT_W'(group * GROUP_WORDS);
    end
  endfunction

  function automatic logic intact_at(input frame_t written, input frame_t frame);
    frame_t distance;
    distance = written - frame;
    return !distance[FRAME_W-1] && distance < FRAME_W'(INDEX_FRAMES);
  endfunction

  assign ranking = u_writer.rank_valid_r || u_writer.rank_hold_r;
  assign write_busy = u_writer.write_valid_r;
  assign rank_expected = next_r - FRAME_W'(WORD_READY_FRAMES + 1) - FRAME_W'($countones(
      request_valid_r
  ));
  assign tracked_written = u_writer.row_written_r[watch_frame_r[INDEX_ADDR_W-1:0]];

  // The reader keeps one rewrite mark per row in this build
  assign tracked_rewritten =
      u_reader.rewritten_r[INDEX_ADDR_W'(watch_frame_r)-u_reader.first_row_r];

  always_comb begin
    logic [ROW_COUNT_W-1:0] count;
    count = '0;
    for (int word = 0; word < FRAME_WORDS; word++) begin
      rank_prefix[word] = count;
      count = count + ROW_COUNT_W'(u_writer.rank_word_valid_r[word]);
    end
    rank_total = count;
  end

  // Follow the model ring's group reads
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      group_known_r <= '0;
    end else begin
      if (group_re) begin
        group_known_r[0] <= 1'b1;
        group_frame_r[0] <= u_reader.current_frame_r;
        group_base_r[0]  <= 8'(u_reader.current_word_r);
        group_end_r[0]   <= current_end;
      end
      group_known_r[1] <= group_known_r[0];
      group_frame_r[1] <= group_frame_r[0];
      group_base_r[1]  <= group_base_r[0];
      group_end_r[1]   <= group_end_r[0];
      if (u_ring.group_read_r[GROUP_READ_LATENCY-2]) begin
        group_known_r[2] <= group_known_r[1];
        group_frame_r[2] <= group_frame_r[1];
        group_base_r[2]  <= group_base_r[1];
        group_end_r[2]   <= group_end_r[1];
      end
    end
  end

  // Frames move through the gather, rank and write stages one after another
  a_hold_frames :
  assert property (@(posedge i_clk) !started_r || (!(u_writer.rank_valid_r && u_writer.rank_hold_r)
      && (!u_writer.rank_valid_r || !phase_r) && (!u_writer.rank_hold_r || phase_r)
      && (!write_busy || !phase_r)
      && (!ranking || u_writer.rank_frame_r == rank_expected)
      && (!write_busy || u_writer.index_wdata_r.frame == rank_expected - FRAME_W'(ranking))
      && (!u_writer.written_valid_r || u_writer.written_frame_r
      == rank_expected - FRAME_W'(ranking) - FRAME_W'(write_busy))));

  for (genvar stage = 0; stage < GATHER_LATENCY; stage++) begin : g_gather_hold
    a_hold_gather :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[stage]
        || (phase_r == (stage % 2 == 0) && request_frame_r[stage] == next_r
        - FRAME_W'(WORD_READY_FRAMES + 1) - FRAME_W'($countones(
        request_valid_r & ((1 << stage) - 1)
    )) && (!request_released_r[stage] || requested_released_r) &&
        (!(u_writer.row_written_r != '0 || u_writer.row_we_r ||
           (ranking && u_writer.rank_released_r)) || request_released_r[stage]) &&
        (stage == 0 || !request_released_r[stage] ||
         (request_valid_r & ((1 << stage) - 1) & ~request_released_r) == '0)));
  end

  // Once a row is written, every later frame is released and written
  a_hold_released :
  assert property (@(posedge i_clk) !started_r
      || (((u_writer.row_written_r == '0 && !u_writer.row_we_r) || requested_released_r)
      && (!ranking || !u_writer.rank_released_r || requested_released_r)
      && (!ranking || (u_writer.row_written_r == '0 && !u_writer.row_we_r)
      || u_writer.rank_released_r)
      && (!write_busy || u_writer.row_written_r == '0 || u_writer.row_we_r)
      && (u_writer.written_valid_r == (u_writer.row_written_r != '0))));

  // Ranks, words and rows of a frame
  for (genvar word = 0; word < FRAME_WORDS; word++) begin : g_rank_hold
    a_hold_rank :
    assert property (@(posedge i_clk) !started_r || !ranking
        || (u_writer.rank_word_r[word] == place_word(
        u_writer.rank_frame_r, word
    ) && u_writer.rank_r[word] == rank_prefix[word]));
  end

  a_hold_rank_count :
  assert property (@(posedge i_clk) !started_r || !ranking || u_writer.rank_count_r == rank_total);

  for (genvar place = 0; place < ROW_WORDS; place++) begin : g_row_hold
    a_hold_write_word :
    assert property (@(posedge i_clk) !started_r || !u_writer.row_we_r
        || ROW_COUNT_W'(place) >= u_writer.index_wdata_r.count
        || of_frame(
        u_writer.row_wdata_r[place], u_writer.index_wdata_r.frame
    ));

    a_hold_row_word :
    assert property (@(posedge i_clk) !started_r || !tracked_written
        || ROW_COUNT_W'(place) >= u_ring.index_r.count
        || of_frame(
        identity_word(u_ring.row_r[place/GROUP_WORDS][place%GROUP_WORDS]), u_ring.index_r.frame
    ));
  end

  a_hold_write :
  assert property (@(posedge i_clk) !started_r || !write_busy
      || (u_writer.index_wdata_r.count <= ROW_COUNT_W'(ROW_WORDS) && (!u_writer.row_we_r
      || u_writer.group_we_r == groups_of(
      u_writer.index_wdata_r.count
  ))));

  a_hold_row :
  assert property (@(posedge i_clk) !started_r || !tracked_written
      || (u_ring.index_r.frame[INDEX_ADDR_W-1:0] == watch_frame_r[INDEX_ADDR_W-1:0]
      && u_ring.index_r.count <= ROW_COUNT_W'(ROW_WORDS) && u_writer.written_valid_r
      && intact_at(
      u_writer.written_frame_r, u_ring.index_r.frame
  )));

  // An index read of the followed row returns the model's entry as it was at the read, and at
  // most one write of the row lands before the entry is checked. The reader has marked that write.
  function automatic logic snapshot_holds(input index_entry_t entry, input logic later);
    return u_ring.index_r == entry || (u_ring.index_r.frame == entry.frame + FRAME_W'(INDEX_FRAMES)
        && u_writer.written_frame_r - u_ring.index_r.frame <= FRAME_W'(later) && tracked_rewritten);
  endfunction

  // A queued span of the followed row is the model's entry until the reader marks the row rewritten
  function automatic logic span_holds(input index_entry_t entry);
    return entry.frame[INDEX_ADDR_W-1:0] != watch_frame_r[INDEX_ADDR_W-1:0]
        || (tracked_written && (tracked_rewritten || u_ring.index_r == entry));
  endfunction

  for (genvar stage = 0; stage < INDEX_READ_LATENCY; stage++) begin : g_index_hold
    index_entry_t index_data;
    assign index_data = u_ring.index_data_r[stage==0?0 : 1];
    for (genvar entry = 0; entry < 2; entry++) begin : g_entry
      a_hold_index :
      assert property (@(posedge i_clk) !started_r || !u_reader.lookup_valid_r[stage]
          || (u_ring.index_tracked_r[stage][entry]
          == (INDEX_ADDR_W'(u_reader.lookup_frame_r[stage] + entry) == watch_frame_r[INDEX_ADDR_W-1:0])
          && (!u_reader.lookup_written_r[stage][entry]
          || u_writer.row_written_r[INDEX_ADDR_W'(u_reader.lookup_frame_r[stage] + entry)])
          && (!u_reader.lookup_written_r[stage][entry] || !u_ring.index_tracked_r[stage][entry]
          || (stage == 0 ? u_ring.index_r == u_ring.index_data_r[0] : snapshot_holds(
          index_data, 1'b0
      ))) && (stage != 1 || u_ring.index_data_r[0] == u_ring.index_data_r[1])));
    end
  end

  a_hold_second_entry :
  assert property (@(posedge i_clk) !started_r || !u_reader.second_valid_r
      || !u_reader.second_written_r || (u_writer.row_written_r[
      u_reader.second_frame_r[INDEX_ADDR_W-1:0]] && (u_reader.second_frame_r[INDEX_ADDR_W-1:0]
      != watch_frame_r[INDEX_ADDR_W-1:0] || snapshot_holds(
      u_reader.second_entry_r, 1'b1
  ))));

  for (genvar slot = 0; slot < SPAN_DEPTH; slot++) begin : g_span_entry_hold
    a_hold_span_entry :
    assert property (@(posedge i_clk) !started_r || span_count <= 4'(slot)
        || (span_entry[slot].count != '0 && (!reading || span_holds(
        span_entry[slot]
    ))));
  end

  assign current_end = 8'(u_reader.current_word_r) + 8'(u_reader.current_left_r);

  a_hold_current_entry :
  assert property (@(posedge i_clk) !started_r || !u_reader.current_valid_r
      || ((u_reader.group_loaded_r == (u_reader.current_word_r[GROUP_OFFSET_W-1:0] != '0))
      && u_reader.current_left_r != '0 && (
      u_reader.current_frame_r[INDEX_ADDR_W-1:0] != watch_frame_r[INDEX_ADDR_W-1:0]
      || (tracked_written && (tracked_rewritten
      || (u_ring.index_r.frame == u_reader.current_frame_r
      && 8'(u_ring.index_r.count) == current_end))))));

  // Group reads in flight hold records of the frame they were read for
  for (genvar stage = 0; stage < 3; stage++) begin : g_group_hold
    for (genvar word = 0; word < GROUP_WORDS; word++) begin : g_word
      record_t data;
      assign data = identity_word(
          stage == 2 ? u_ring.group_out_r[word] : u_ring.group_data_r[stage][word]
      );
      a_hold_group_word :
      assert property (@(posedge i_clk) !started_r || !group_known_r[stage]
          || group_frame_r[stage][INDEX_ADDR_W-1:0] != watch_frame_r[INDEX_ADDR_W-1:0]
          || group_base_r[stage] + 8'(word) >= group_end_r[stage]
          || of_frame(
          data, group_frame_r[stage]
      ));
    end
  end

  a_hold_group_tracked :
  assert property (@(posedge i_clk) !started_r || !group_known_r[2]
      || u_ring.group_out_tracked_r
      == (group_frame_r[2][INDEX_ADDR_W-1:0] == watch_frame_r[INDEX_ADDR_W-1:0]));

  for (genvar read = 0; read < GROUP_READ_LATENCY - 1; read++) begin : g_read_hold
    a_hold_read :
    assert property (@(posedge i_clk) !started_r || !u_ring.group_read_r[read]
        || (phase_r == (read % 2 == 1) && group_known_r[read == 0 ? 0 : 1]
        && u_ring.group_tracked_r[read] == (group_frame_r[read == 0 ? 0 : 1][INDEX_ADDR_W-1:0]
        == watch_frame_r[INDEX_ADDR_W-1:0])));
  end

  // Each item takes the youngest group read no later than itself, and the reader's next word the
  // youngest of all
  function automatic int group_source(input int stage);
    for (int read = stage; read < GROUP_READ_LATENCY - 1; read++) begin
      if (u_ring.group_read_r[read]) begin
        return read == 0 ? 0 : 1;
      end
    end
    return 2;
  endfunction

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_item_hold
    a_hold_item :
    assert property (@(posedge i_clk) !started_r || !u_reader.stage_valid_r[stage]
        || stage_kind[stage] != WORD_RECORD || (group_known_r[group_source(
        stage
    )] && group_frame_r[group_source(
        stage
    )] == item_frame_r[stage] && group_base_r[group_source(
        stage
    )] + 8'(u_reader.stage_offset_r[stage]) < group_end_r[group_source(
        stage
    )]));
  end

  a_hold_loaded :
  assert property (@(posedge i_clk) !started_r || !u_reader.current_valid_r
      || !u_reader.group_loaded_r || (group_known_r[group_source(
      0
  )] && group_frame_r[group_source(
      0
  )] == u_reader.current_frame_r && group_base_r[group_source(
      0
  )] == 8'({u_reader.current_word_r[WORD_INDEX_W-1:GROUP_OFFSET_W], GROUP_OFFSET_W'(0)}) &&
      group_end_r[group_source(
      0
  )] == current_end));

`endif

  // An event leaves with records, two events leave one after the other, and the followed
  // record leaves in a complete event
  c_event_records :
  cover property (@(posedge i_clk) started_r && is_trailer && keyed_r);

  c_two_events :
  cover property (@(posedge i_clk) started_r && is_trailer && keyed_r && events_r == 2'd1);

  c_watch_sent :
  cover property (@(posedge i_clk) started_r && is_trailer && !push_word[TRAILER_TRUNC_BIT]
      && !push_word[TRAILER_LOST_BIT] && watch_count_r == 2'd1);

endmodule

`undef RULE_CHECK

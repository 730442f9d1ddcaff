// Readout gather proof harness

// The frame and release checks are proved in their own task and assumed in the record tasks
`ifdef TCT_PROOF_FRAMES
`define FRAME_CHECK(name, expr) name : assert property (@(posedge i_clk) expr);
`else
`define FRAME_CHECK(name, expr) name : assume property (@(posedge i_clk) expr);
`define TCT_PROOF_RECORDS
`endif

module tct_readout_gather_check
  import tct_pkg::*;
  import tct_readout_pkg::*;
  import tct_readout_check_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input frame_t                    i_sync_frame,
    input logic                      i_release,
    input logic                      i_cluster_valid,
    input logic                      i_cluster_top,
    input logic   [             4:0] i_cluster_age,
    input logic   [MAX_CLUSTERS-1:0] i_cluster_rec_valid,
    input logic                      i_single_valid,
    input logic                      i_single_top,
    input logic   [             4:0] i_single_age,
    input logic   [ NUM_SINGLES-1:0] i_single_fire,
    input frame_t                    i_track_frame,
    input logic   [             1:0] i_track_slot
);

  localparam int RECORD_AGE_MAX = WORD_READY_FRAMES - 2;
  localparam int RELEASE_COUNT_W = $clog2(WORD_READY_FRAMES + 2);

  logic                                            started_r = 1'b0;
  frame_t                                          next_r;
  logic                                            phase_r;
  logic                                            rel_valid;
  logic                                            released_any_r;
  frame_t                                          last_rel_r;
  logic    [RELEASE_COUNT_W-1:0]                   release_count_r;
  frame_t                                          cluster_frame;
  frame_t                                          single_frame;
  record_t [   MAX_CLUSTERS-1:0]                   cluster_rec;
  record_t [   MAX_CLUSTERS-1:0]                   position_rec;
  record_t [   MAX_CLUSTERS-1:0]                   polar_rec;
  record_t [    NUM_SINGLES-1:0]                   single_rec;

  logic                                            read_valid;
  frame_t                                          read_frame;
  logic    [ GATHER_LATENCY-1:0]                   request_valid_r;
  frame_t  [ GATHER_LATENCY-1:0]                   request_frame_r;
  logic    [ GATHER_LATENCY-1:0]                   request_released_r;

  logic                                            frame_valid;
  frame_t                                          frame;
  logic                                            frame_present;
  logic                                            frame_released;
  logic    [    FRAME_WORDS-1:0]                   word_valid;
  record_t [    FRAME_WORDS-1:0]                   word;
  logic    [    FRAME_WORDS-1:0]                   word_right;

  frame_t                                          track_frame_r;
  logic    [                1:0]                   track_slot_r;
  logic    [                1:0]                   track_fed_r;
  logic    [                1:0][MAX_CLUSTERS-1:0] track_valid_r;
  logic    [                1:0]                   track_single_fed_r;
  logic    [                1:0][ NUM_SINGLES-1:0] track_fire_r;
  logic                                            track_out;
  logic    [                1:0][MAX_CLUSTERS-1:0] cluster_out;
  logic    [                1:0][ NUM_SINGLES-1:0] single_out;
  logic    [                1:0][MAX_CLUSTERS-1:0] cluster_whole;

  tct_readout_gather u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rel_valid        (rel_valid),
      .i_rel_frame        (next_r),
      .i_cluster_valid    (i_cluster_valid),
      .i_cluster_frame    (cluster_frame),
      .i_cluster_top      (i_cluster_top),
      .i_cluster_rec_valid(i_cluster_rec_valid),
      .i_cluster_rec      (cluster_rec),
      .i_position_rec     (position_rec),
      .i_polar_rec        (polar_rec),
      .i_single_valid     (i_single_valid),
      .i_single_frame     (single_frame),
      .i_single_top       (i_single_top),
      .i_single_fire      (i_single_fire),
      .i_single_rec       (single_rec),
      .i_pair_valid       (1'b0),
      .i_pair_frame       ('0),
      .i_pair_fire        ('0),
      .i_pair_rec         ('0),
      .i_mc_valid         (1'b0),
      .i_mc_frame         ('0),
      .i_mult_fire        (1'b0),
      .i_mult_rec         ('0),
      .i_calib_fire       ('0),
      .i_calib_rec        ('0),
      .i_read_valid       (read_valid),
      .i_read_frame       (read_frame),
      .o_frame_valid      (frame_valid),
      .o_frame            (frame),
      .o_frame_present    (frame_present),
      .o_frame_released   (frame_released),
      .o_word_valid       (word_valid),
      .o_word             (word)
  );

  // Reset in the first cycle, then run synchronized from frame S in phase 0
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r == i_rst_n);

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      phase_r <= 1'b0;
      next_r <= i_sync_frame;
      track_frame_r <= i_track_frame;
      track_slot_r <= i_track_slot;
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
      released_any_r  <= 1'b0;
      release_count_r <= '0;
    end else if (rel_valid) begin
      released_any_r <= 1'b1;
      last_rel_r <= next_r;
      if (release_count_r != RELEASE_COUNT_W'(WORD_READY_FRAMES + 1)) begin
        release_count_r <= release_count_r + 1'b1;
      end
    end
  end

  // Deliver half-frames of released frames before their read, 4 to 28 frames after release.
  // Order and repeats are left free, because the gather keeps the last delivery of each half.
  assign cluster_frame = last_rel_r - FRAME_W'(i_cluster_age);
  assign single_frame  = last_rel_r - FRAME_W'(i_single_age);

  assume property (@(posedge i_clk) !i_cluster_valid || (released_any_r && !rel_valid
      && i_cluster_age >= 5'(EVAL_OFFSET) && i_cluster_age <= 5'(RECORD_AGE_MAX)));

  assume property (@(posedge i_clk) !i_single_valid || (released_any_r && !rel_valid
      && i_single_age >= 5'(EVAL_OFFSET) && i_single_age <= 5'(RECORD_AGE_MAX)));

  // Valid clusters are packed from slot 0
  assume property (@(posedge i_clk) (i_cluster_rec_valid & (i_cluster_rec_valid + 1'b1)) == '0);

  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_cluster
    assign cluster_rec[slot]  = make_cluster(cluster_frame, i_cluster_top, 2'(slot));
    assign position_rec[slot] = {TYPE_POSITION, 55'd0};
    assign polar_rec[slot]    = {TYPE_POLAR, 55'd0};
  end

  for (genvar unit = 0; unit < NUM_SINGLES; unit++) begin : g_single
    assign single_rec[unit] = make_single(single_frame, i_single_top);
  end

  // Request frame F at the release of F + WORD_READY_FRAMES, as the readout does while no lowered
  // ALIGN_DELAY skips frames
  assign read_valid = rel_valid;
  assign read_frame = next_r - FRAME_W'(WORD_READY_FRAMES);

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      request_valid_r <= '0;
    end else begin
      request_valid_r <= {request_valid_r[GATHER_LATENCY-2:0], read_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    request_frame_r <= {request_frame_r[GATHER_LATENCY-2:0], read_frame};
    request_released_r <= {
      request_released_r[GATHER_LATENCY-2:0], release_count_r >= RELEASE_COUNT_W'(WORD_READY_FRAMES)
    };
  end

  // Note what each half of the tracked frame received, until the frame leaves
  assign track_out = frame_valid && frame == track_frame_r;

  always_ff @(posedge i_clk) begin
    if (!started_r || track_out) begin
      track_fed_r <= '0;
      track_single_fed_r <= '0;
    end else begin
      if (i_cluster_valid && cluster_frame == track_frame_r) begin
        track_fed_r[i_cluster_top]   <= 1'b1;
        track_valid_r[i_cluster_top] <= i_cluster_rec_valid;
      end
      if (i_single_valid && single_frame == track_frame_r) begin
        track_single_fed_r[i_single_top] <= 1'b1;
        track_fire_r[i_single_top] <= i_single_fire;
      end
    end
  end

  for (genvar place = 0; place < FRAME_WORDS; place++) begin : g_place
    assign word_right[place] = !word_valid[place] || word[place] == place_word(frame, place);
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_slot
      localparam int PLACE = HALF_WORDS * half + CLUSTER_WORDS * slot;
      if (slot + 1 < MAX_CLUSTERS) begin : g_next
        assign cluster_whole[half][slot] = word_valid[PLACE+:CLUSTER_WORDS] == '0
            ? word_valid[PLACE+CLUSTER_WORDS] == 1'b0 : word_valid[PLACE+:CLUSTER_WORDS] == '1;
      end else begin : g_last
        assign cluster_whole[half][slot] = word_valid[PLACE+:CLUSTER_WORDS] == '0
            || word_valid[PLACE+:CLUSTER_WORDS] == '1;
      end
      assign cluster_out[half][slot] = word_valid[cluster_place(half==1, 2'(slot))];
    end
    for (genvar unit = 0; unit < NUM_SINGLES; unit++) begin : g_unit
      assign single_out[half][unit] = word_valid[single_place(half==1)+2*unit];
    end
  end

  // Frames leave the requested number of cycles after their request
  `FRAME_CHECK(a_frame_timing, !started_r || frame_valid == request_valid_r[GATHER_LATENCY-1])

  `FRAME_CHECK(a_frame_number,
               !started_r || !frame_valid || frame == request_frame_r[GATHER_LATENCY-1])

  // Only frames that were released are marked so
  `FRAME_CHECK(a_frame_released,
               !started_r || !frame_valid || frame_released == request_released_r[GATHER_LATENCY-1])

`ifdef TCT_PROOF_CLUSTERS
  // Every cluster, position and polar word passed on is the record of its frame and place
  a_cluster_words_right :
  assert property (@(posedge i_clk) !started_r || !track_out || (&word_right[cluster_place(
      1'b1, track_slot_r
  )+:CLUSTER_WORDS] && &word_right[cluster_place(
      1'b0, track_slot_r
  )+:CLUSTER_WORDS]));

  // Clusters come whole and packed
  a_clusters_packed :
  assert property (@(posedge i_clk) !started_r || !track_out || &cluster_whole);

  // A frame that was fed arrives present with every cluster it was fed
  a_track_present :
  assert property (@(posedge i_clk) !started_r || !track_out || track_fed_r == '0 || frame_present);

  for (genvar half = 0; half < 2; half++) begin : g_track_cluster
    a_track_clusters :
    assert property (@(posedge i_clk) !started_r || !track_out || !track_fed_r[half]
        || cluster_out[half] == track_valid_r[half]);
  end
`endif

`ifdef TCT_PROOF_SINGLES
  // Every singles word passed on is the record of its frame and place, and records of units not
  // fed never appear
  a_single_words_right :
  assert property (@(posedge i_clk) !started_r || !track_out
      || (&word_right[PAIR_BASE-1:SINGLE_BASE] && word_valid[FRAME_WORDS-1:PAIR_BASE] == '0));

  for (genvar half = 0; half < 2; half++) begin : g_track_single
    a_track_singles :
    assert property (@(posedge i_clk) !started_r || !track_out || !track_single_fed_r[half]
        || single_out[half] == track_fire_r[half]);
  end
`endif

  // Induction invariants: the harness and release state, the read pipeline, and the two
  // entries of the tracked frame in each memory, with the write that may be on its way to them
  localparam int CLUSTER_ENTRY_W = FRAME_W + MAX_CLUSTERS + 3 * MAX_CLUSTERS * RECORD_W;
  localparam int SINGLE_ENTRY_W = FRAME_W + NUM_SINGLES + NUM_SINGLES * RECORD_W;
  localparam int CLUSTER_COLUMNS = (CLUSTER_ENTRY_W + RECORD_W - 1) / RECORD_W;
  localparam int SINGLE_COLUMNS = (SINGLE_ENTRY_W + RECORD_W - 1) / RECORD_W;
  localparam int CLUSTER_FRAME_LSB = CLUSTER_ENTRY_W - FRAME_W;
  localparam int SINGLE_FRAME_LSB = SINGLE_ENTRY_W - FRAME_W;
  localparam int RECORDS_W = MAX_CLUSTERS * RECORD_W;

  // The cluster and singles stores are two rows of 64-deep register files, row by the top address
  // bit
  localparam int MACRO_ADDR_W = 6;
  localparam int MACRO_ROWS = 2;

  logic                       track_requested;
  frame_t                     track_lag;
  logic   [GATHER_ADDR_W-1:0] track_top_address;
  logic   [GATHER_ADDR_W-1:0] track_bottom_address;

  assign track_top_address = {track_frame_r[GATHER_SLOT_W-1:0], 1'b1};
  assign track_bottom_address = {track_frame_r[GATHER_SLOT_W-1:0], 1'b0};

  assign track_lag = last_rel_r - track_frame_r;

  always_comb begin
    track_requested = 1'b0;
    for (int stage = 0; stage < GATHER_LATENCY; stage++) begin
      if (request_valid_r[stage] && request_frame_r[stage] == track_frame_r) begin
        track_requested = 1'b1;
      end
    end
  end

  // Check that an entry holds the records of its own frame and half in the tracked slot. The
  // slot is free, so every slot is covered, and the other slots' records are left out of the
  // invariants to keep the induction small.
  function automatic logic cluster_entry_right(input logic [CLUSTER_ENTRY_W-1:0] entry,
                                               input logic top, input logic [1:0] slot);
    frame_t                    stored_frame;
    logic   [MAX_CLUSTERS-1:0] stored_valid;
    stored_frame = entry[CLUSTER_FRAME_LSB+:FRAME_W];
    stored_valid = entry[3*RECORDS_W+:MAX_CLUSTERS];
    return (stored_valid & (stored_valid + 1'b1)) == '0
        && entry[2*RECORDS_W+RECORD_W*slot+:RECORD_W] == make_cluster(
        stored_frame, top, slot
    ) && entry[RECORDS_W+RECORD_W*slot+:RECORD_W] == {TYPE_POSITION, 55'd0} &&
        entry[RECORD_W*slot+:RECORD_W] == {TYPE_POLAR, 55'd0};
  endfunction

  // Compare two entries in their tag, valid bits and tracked slot
  function automatic logic cluster_same(input logic [CLUSTER_ENTRY_W-1:0] first,
                                        input logic [CLUSTER_ENTRY_W-1:0] second,
                                        input logic [1:0] slot);
    return first[3*RECORDS_W+:FRAME_W+MAX_CLUSTERS] == second[3*RECORDS_W+:FRAME_W+MAX_CLUSTERS]
        && first[2*RECORDS_W+RECORD_W*slot+:RECORD_W]
        == second[2*RECORDS_W+RECORD_W*slot+:RECORD_W]
        && first[RECORDS_W+RECORD_W*slot+:RECORD_W] == second[RECORDS_W+RECORD_W*slot+:RECORD_W]
        && first[RECORD_W*slot+:RECORD_W] == second[RECORD_W*slot+:RECORD_W];
  endfunction

  function automatic logic single_entry_right(input logic [SINGLE_ENTRY_W-1:0] entry,
                                              input logic top);
    logic right;
    right = 1'b1;
    for (int unit = 0; unit < NUM_SINGLES; unit++) begin
      right &= entry[RECORD_W*unit+:RECORD_W] == make_single(entry[SINGLE_FRAME_LSB+:FRAME_W], top);
    end
    return right;
  endfunction

  // Release state
  `FRAME_CHECK(
      a_next_frame,
      !started_r || !released_any_r || (next_r == last_rel_r + FRAME_W'(1) && u_dut.rel_seen_r && u_dut.rel_prev_r == last_rel_r && release_count_r != '0))

  `FRAME_CHECK(
      a_no_release,
      !started_r || released_any_r || (!u_dut.rel_seen_r && release_count_r == '0 && u_dut.released_map_r == '0))

  `FRAME_CHECK(a_unused_units,
               !started_r || (u_dut.pair_written_r == '0 && u_dut.mc_written_r == '0))

  for (genvar age = 0; age < WORD_READY_FRAMES; age++) begin : g_released
    `FRAME_CHECK(a_released_map,
                 !started_r || !released_any_r || u_dut.released_map_r[8'(last_rel_r - FRAME_W'(age))] == (release_count_r > RELEASE_COUNT_W'(age)))
  end

  `FRAME_CHECK(
      a_track_recent,
      !started_r || (track_fed_r == '0 && track_single_fed_r == '0) || (released_any_r && (track_lag < FRAME_W'(WORD_READY_FRAMES) || track_requested)))

  // Requests, each in phase 0 for the frame 30 before its release
  for (genvar stage = 0; stage < GATHER_LATENCY; stage++) begin : g_request
    frame_t request_lag;

    assign request_lag = last_rel_r - request_frame_r[stage] - FRAME_W'(WORD_READY_FRAMES);

    `FRAME_CHECK(a_request_frame,
                 !started_r || !request_valid_r[stage] || (released_any_r && phase_r == (stage % 2 == 0) && request_lag <= FRAME_W'(stage / 2)))
  end

  // Read pipeline, the top half read with the request and the bottom half in the next cycle
  `FRAME_CHECK(
      a_read_control,
      !started_r || (u_dut.read_top_r == request_valid_r[0] && u_dut.return_top_r == request_valid_r[RAM_READ_LATENCY-1:0] && u_dut.return_bottom_r == request_valid_r[RAM_READ_LATENCY:1]))

  `FRAME_CHECK(
      a_read_frame,
      !started_r || !(request_valid_r[0] || request_valid_r[1]) || (u_dut.read_frame_r == (request_valid_r[0] ? request_frame_r[0] : request_frame_r[1]) && u_dut.read_released_r == (request_valid_r[0] ? request_released_r[0] : request_released_r[1])))

  for (genvar stage = 0; stage < RAM_READ_LATENCY; stage++) begin : g_return
    `FRAME_CHECK(a_return_top,
                 !started_r || !request_valid_r[stage] || u_dut.return_frame_r[stage] == request_frame_r[stage])

    `FRAME_CHECK(a_return_bottom,
                 !started_r || !request_valid_r[stage+1] || (u_dut.return_frame_r[stage] == request_frame_r[stage+1] && u_dut.return_released_r[stage] == request_released_r[stage+1]))

`ifdef TCT_PROOF_CLUSTERS
    a_return_top_written :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[stage]
        || request_frame_r[stage] != track_frame_r
        || u_dut.return_cluster_written_r[stage] == u_dut.cluster_written_r[track_top_address]);

    a_return_bottom_written :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[stage+1]
        || request_frame_r[stage+1] != track_frame_r
        || u_dut.return_cluster_written_r[stage] == u_dut.cluster_written_r[track_bottom_address]);
`endif

`ifdef TCT_PROOF_SINGLES
    a_return_top_single_written :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[stage]
        || request_frame_r[stage] != track_frame_r
        || u_dut.return_single_written_r[stage] == u_dut.single_written_r[track_top_address]);

    a_return_bottom_single_written :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[stage+1]
        || request_frame_r[stage+1] != track_frame_r
        || u_dut.return_single_written_r[stage] == u_dut.single_written_r[track_bottom_address]);
`endif
  end

`ifdef TCT_PROOF_RECORDS
  // Memory contents, the pending write and the reads of the tracked frame, in each half
  logic   [CLUSTER_ENTRY_W-1:0] cluster_pending;
  logic   [ SINGLE_ENTRY_W-1:0] single_pending;
  logic                         cluster_write_pending;
  logic                         single_write_pending;
  frame_t                       cluster_pending_lag;
  frame_t                       single_pending_lag;
  logic                         track_top_read;
  logic                         track_bottom_read;

  assign cluster_pending = u_dut.u_cluster_ram.req_wdata_r;
  assign single_pending = u_dut.u_single_ram.req_wdata_r;
  assign cluster_write_pending = |u_dut.u_cluster_ram.g_macro.row_we_r;
  assign single_write_pending = |u_dut.u_single_ram.g_macro.row_we_r;
  assign cluster_pending_lag = last_rel_r - cluster_pending[CLUSTER_FRAME_LSB+:FRAME_W];
  assign single_pending_lag = last_rel_r - single_pending[SINGLE_FRAME_LSB+:FRAME_W];

`ifdef TCT_PROOF_CLUSTERS
  a_cluster_pending :
  assert property (@(posedge i_clk) !started_r || !cluster_write_pending || (cluster_entry_right(
      cluster_pending, u_dut.u_cluster_ram.req_waddr_r[0], track_slot_r
  ) && cluster_pending[CLUSTER_FRAME_LSB+:GATHER_SLOT_W] == u_dut.u_cluster_ram.req_waddr_r[
      GATHER_ADDR_W-1:1] && u_dut.cluster_written_r[u_dut.u_cluster_ram.req_waddr_r] &&
      released_any_r && cluster_pending_lag >= FRAME_W'(EVAL_OFFSET) &&
      cluster_pending_lag <= FRAME_W'(RECORD_AGE_MAX + 1)));
`endif

`ifdef TCT_PROOF_SINGLES
  a_single_pending :
  assert property (@(posedge i_clk) !started_r || !single_write_pending || (single_entry_right(
      single_pending, u_dut.u_single_ram.req_waddr_r[0]
  ) && single_pending[SINGLE_FRAME_LSB+:GATHER_SLOT_W] == u_dut.u_single_ram.req_waddr_r[
      GATHER_ADDR_W-1:1] && u_dut.single_written_r[u_dut.u_single_ram.req_waddr_r] &&
      released_any_r && single_pending_lag >= FRAME_W'(EVAL_OFFSET) &&
      single_pending_lag <= FRAME_W'(RECORD_AGE_MAX + 1)));
`endif

  // Each row enable of a store follows the row bit of its registered address, which the induction
  // needs because the two are separate registers of the wrapper
  for (genvar macro_row = 0; macro_row < MACRO_ROWS; macro_row++) begin : g_row_rules
`ifdef TCT_PROOF_CLUSTERS
    a_cluster_row_write :
    assert property (@(posedge i_clk) !started_r || !u_dut.u_cluster_ram.g_macro.row_we_r[macro_row]
        || u_dut.u_cluster_ram.req_waddr_r[GATHER_ADDR_W-1] == 1'(macro_row));

    a_cluster_row_read :
    assert property (@(posedge i_clk) !started_r || !u_dut.u_cluster_ram.g_macro.row_re_r[macro_row]
        || u_dut.u_cluster_ram.req_raddr_r[GATHER_ADDR_W-1] == 1'(macro_row));
`endif

`ifdef TCT_PROOF_SINGLES
    a_single_row_write :
    assert property (@(posedge i_clk) !started_r || !u_dut.u_single_ram.g_macro.row_we_r[macro_row]
        || u_dut.u_single_ram.req_waddr_r[GATHER_ADDR_W-1] == 1'(macro_row));

    a_single_row_read :
    assert property (@(posedge i_clk) !started_r || !u_dut.u_single_ram.g_macro.row_re_r[macro_row]
        || u_dut.u_single_ram.req_raddr_r[GATHER_ADDR_W-1] == 1'(macro_row));
`endif
  end

  // The read stages of the row mux follow the row enables of the same reads
`ifdef TCT_PROOF_CLUSTERS
  a_cluster_read_enable :
  assert property (@(posedge i_clk) !started_r || u_dut.u_cluster_ram.g_macro.g_rows.req_re_r
      == |u_dut.u_cluster_ram.g_macro.row_re_r);

  a_cluster_read_stage :
  assert property (@(posedge i_clk) !started_r || u_dut.u_cluster_ram.g_macro.g_rows.array_read_r
      == (u_dut.u_cluster_ram.g_macro.g_row[0].row_read_r
      || u_dut.u_cluster_ram.g_macro.g_row[1].row_read_r));
`endif

`ifdef TCT_PROOF_SINGLES
  a_single_read_enable :
  assert property (@(posedge i_clk) !started_r || u_dut.u_single_ram.g_macro.g_rows.req_re_r
      == |u_dut.u_single_ram.g_macro.row_re_r);

  a_single_read_stage :
  assert property (@(posedge i_clk) !started_r || u_dut.u_single_ram.g_macro.g_rows.array_read_r
      == (u_dut.u_single_ram.g_macro.g_row[0].row_read_r
      || u_dut.u_single_ram.g_macro.g_row[1].row_read_r));
`endif

  for (genvar half = 0; half < 2; half++) begin : g_entry
    logic    [  GATHER_ADDR_W-1:0] address;
    logic    [   MACRO_ADDR_W-1:0] macro_address;
    logic                          row;
    record_t [CLUSTER_COLUMNS-1:0] cluster_row_column   [MACRO_ROWS];
    record_t [ SINGLE_COLUMNS-1:0] single_row_column    [MACRO_ROWS];
    record_t [CLUSTER_COLUMNS-1:0] cluster_row_out      [MACRO_ROWS];
    record_t [ SINGLE_COLUMNS-1:0] single_row_out       [MACRO_ROWS];
    logic    [     MACRO_ROWS-1:0] cluster_row_read;
    logic    [     MACRO_ROWS-1:0] single_row_read;
    record_t [CLUSTER_COLUMNS-1:0] cluster_column;
    record_t [ SINGLE_COLUMNS-1:0] single_column;
    record_t [CLUSTER_COLUMNS-1:0] cluster_out_column;
    record_t [ SINGLE_COLUMNS-1:0] single_out_column;
    logic    [CLUSTER_ENTRY_W-1:0] cluster_entry;
    logic    [ SINGLE_ENTRY_W-1:0] single_entry;
    logic                          cluster_pending_here;
    logic                          single_pending_here;
    logic                          cluster_match;
    logic                          single_match;

    assign address = {track_frame_r[GATHER_SLOT_W-1:0], 1'(half)};
    assign macro_address = address[MACRO_ADDR_W-1:0];
    assign row = address[GATHER_ADDR_W-1];

    for (genvar macro_row = 0; macro_row < MACRO_ROWS; macro_row++) begin : g_macro_row
      for (genvar column = 0; column < CLUSTER_COLUMNS; column++) begin : g_cluster_column
        assign cluster_row_column[macro_row][column] = u_dut.u_cluster_ram.g_macro.g_row[
            macro_row].g_column[column].g_64x64.u_macro.mem_r[macro_address];
        assign cluster_row_out[macro_row][column] = u_dut.u_cluster_ram.g_macro.g_row[
            macro_row].g_column[column].g_64x64.u_macro.rdata_out;
      end

      for (genvar column = 0; column < SINGLE_COLUMNS; column++) begin : g_single_column
        assign single_row_column[macro_row][column] = u_dut.u_single_ram.g_macro.g_row[
            macro_row].g_column[column].g_64x64.u_macro.mem_r[macro_address];
        assign single_row_out[macro_row][column] = u_dut.u_single_ram.g_macro.g_row[
            macro_row].g_column[column].g_64x64.u_macro.rdata_out;
      end

      assign cluster_row_read[macro_row] = u_dut.u_cluster_ram.g_macro.g_row[macro_row].row_read_r;
      assign single_row_read[macro_row]  = u_dut.u_single_ram.g_macro.g_row[macro_row].row_read_r;
    end

    assign cluster_column = cluster_row_column[row];
    assign cluster_out_column = cluster_row_out[row];
    assign single_column = single_row_column[row];
    assign single_out_column = single_row_out[row];

    assign cluster_entry = CLUSTER_ENTRY_W'(cluster_column);
    assign single_entry = SINGLE_ENTRY_W'(single_column);
    assign cluster_pending_here = cluster_write_pending
        && u_dut.u_cluster_ram.req_waddr_r == address;
    assign single_pending_here = single_write_pending && u_dut.u_single_ram.req_waddr_r == address;
    assign cluster_match = u_dut.cluster_written_r[address]
        && cluster_entry[CLUSTER_FRAME_LSB+:FRAME_W] == track_frame_r;
    assign single_match = u_dut.single_written_r[address]
        && single_entry[SINGLE_FRAME_LSB+:FRAME_W] == track_frame_r;

`ifdef TCT_PROOF_CLUSTERS
    a_cluster_entry :
    assert property (@(posedge i_clk) !started_r || !u_dut.cluster_written_r[address]
        || cluster_pending_here || (cluster_entry_right(
        cluster_entry, half == 1, track_slot_r
    ) && cluster_entry[CLUSTER_FRAME_LSB+:GATHER_SLOT_W] == track_frame_r[GATHER_SLOT_W-1:0]));

`endif

`ifdef TCT_PROOF_SINGLES
    a_single_entry :
    assert property (@(posedge i_clk) !started_r || !u_dut.single_written_r[address]
        || single_pending_here || (single_entry_right(
        single_entry, half == 1
    ) && single_entry[SINGLE_FRAME_LSB+:GATHER_SLOT_W] == track_frame_r[GATHER_SLOT_W-1:0]));

`endif

`ifdef TCT_PROOF_CLUSTERS
    a_cluster_kept :
    assert property (@(posedge i_clk) !started_r || !track_fed_r[half]
        || (u_dut.cluster_written_r[address] && (cluster_pending_here
        ? (cluster_pending[CLUSTER_FRAME_LSB+:FRAME_W] == track_frame_r
        && cluster_pending[3*RECORDS_W+:MAX_CLUSTERS] == track_valid_r[half])
        : (cluster_entry[CLUSTER_FRAME_LSB+:FRAME_W] == track_frame_r
        && cluster_entry[3*RECORDS_W+:MAX_CLUSTERS] == track_valid_r[half]))));

`endif

`ifdef TCT_PROOF_SINGLES
    a_single_kept :
    assert property (@(posedge i_clk) !started_r || !track_single_fed_r[half]
        || (u_dut.single_written_r[address] && (single_pending_here
        ? (single_pending[SINGLE_FRAME_LSB+:FRAME_W] == track_frame_r
        && single_pending[NUM_SINGLES*RECORD_W+:NUM_SINGLES] == track_fire_r[half])
        : (single_entry[SINGLE_FRAME_LSB+:FRAME_W] == track_frame_r
        && single_entry[NUM_SINGLES*RECORD_W+:NUM_SINGLES] == track_fire_r[half]))));
`endif

    // The read of this half is requested in stage 0 for the top half and stage 1 for the bottom
    // half, reaches the macro output one cycle later and the wrapper output the cycle after
    localparam int READ_STAGE = (half == 1) ? 0 : 1;

`ifdef TCT_PROOF_CLUSTERS
    a_cluster_read_request :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE]
        || request_frame_r[READ_STAGE] != track_frame_r
        || (u_dut.u_cluster_ram.req_raddr_r == address
        && u_dut.u_cluster_ram.g_macro.row_re_r[row] && !cluster_pending_here));

    a_cluster_read_macro :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE+1]
        || request_frame_r[READ_STAGE+1] != track_frame_r
        || (cluster_row_read[row]
        && cluster_same(
        CLUSTER_ENTRY_W'(cluster_out_column), cluster_entry, track_slot_r
    ) && !cluster_pending_here));

    a_cluster_read_row :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE+1]
        || request_frame_r[READ_STAGE+1] != track_frame_r
        || u_dut.u_cluster_ram.g_macro.g_rows.data_row_r == row);

    a_cluster_out_row :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE+2]
        || request_frame_r[READ_STAGE+2] != track_frame_r
        || u_dut.u_cluster_ram.g_macro.g_rows.out_row_r == row);

    a_cluster_read_data :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE+2]
        || request_frame_r[READ_STAGE+2] != track_frame_r
        || (cluster_same(
        u_dut.cluster_rdata, cluster_entry, track_slot_r
    ) && !cluster_pending_here));
`endif

`ifdef TCT_PROOF_SINGLES
    a_single_read_request :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE]
        || request_frame_r[READ_STAGE] != track_frame_r
        || (u_dut.u_single_ram.req_raddr_r == address && u_dut.u_single_ram.g_macro.row_re_r[row]
        && !single_pending_here));

    a_single_read_macro :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE+1]
        || request_frame_r[READ_STAGE+1] != track_frame_r
        || (single_row_read[row]
        && SINGLE_ENTRY_W'(single_out_column) == single_entry && !single_pending_here));

    a_single_read_row :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE+1]
        || request_frame_r[READ_STAGE+1] != track_frame_r
        || u_dut.u_single_ram.g_macro.g_rows.data_row_r == row);

    a_single_out_row :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE+2]
        || request_frame_r[READ_STAGE+2] != track_frame_r
        || u_dut.u_single_ram.g_macro.g_rows.out_row_r == row);

    a_single_read_data :
    assert property (@(posedge i_clk) !started_r || !request_valid_r[READ_STAGE+2]
        || request_frame_r[READ_STAGE+2] != track_frame_r
        || (u_dut.single_rdata == single_entry && !single_pending_here));
`endif
  end

  // Top half held while the bottom half returns
`ifdef TCT_PROOF_CLUSTERS
  a_top_clusters_held :
  assert property (@(posedge i_clk) !started_r || !request_valid_r[RAM_READ_LATENCY]
      || request_frame_r[RAM_READ_LATENCY] != track_frame_r
      || (u_dut.top_cluster_match_r == g_entry[1].cluster_match
      && u_dut.top_cluster_valid_r == (g_entry[1].cluster_match
      ? g_entry[1].cluster_entry[3*RECORDS_W+:MAX_CLUSTERS] : '0)
      && u_dut.top_cluster_rec_r[track_slot_r]
      == g_entry[1].cluster_entry[2*RECORDS_W+RECORD_W*track_slot_r+:RECORD_W]
      && u_dut.top_position_rec_r[track_slot_r]
      == g_entry[1].cluster_entry[RECORDS_W+RECORD_W*track_slot_r+:RECORD_W]
      && u_dut.top_polar_rec_r[track_slot_r]
      == g_entry[1].cluster_entry[RECORD_W*track_slot_r+:RECORD_W]));
`endif

`ifdef TCT_PROOF_SINGLES
  a_top_singles_held :
  assert property (@(posedge i_clk) !started_r || !request_valid_r[RAM_READ_LATENCY]
      || request_frame_r[RAM_READ_LATENCY] != track_frame_r
      || (u_dut.top_single_fire_r == (g_entry[1].single_match
      ? g_entry[1].single_entry[NUM_SINGLES*RECORD_W+:NUM_SINGLES] : '0)
      && u_dut.top_single_rec_r == g_entry[1].single_entry[0+:NUM_SINGLES*RECORD_W]));
`endif

`endif

endmodule

`undef FRAME_CHECK

// Readout proof harness

module tct_readout_check
  import tct_pkg::*;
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
    input logic                      i_l1a_valid,
    input logic   [             5:0] i_l1a_age,
    input logic                      i_axis_tready,
    input frame_t                    i_watch_frame,
    input logic                      i_watch_top,
    input logic   [             2:0] i_watch_slot
);

  localparam int KEY_W = FRAME_W + 5;
  localparam int RECORD_AGE_MAX = WORD_READY_FRAMES - 2;

  logic                       started_r = 1'b0;
  logic                       phase_r;
  frame_t                     sync_frame_r;
  frame_t                     next_r;
  logic                       rel_valid;
  logic                       released_any_r;
  frame_t                     last_rel_r;
  frame_t                     cluster_frame;
  frame_t                     single_frame;
  frame_t                     l1a_frame;
  frame_t                     cluster_lag;
  frame_t                     single_lag;
  logic                       cluster_seen_r;
  frame_t                     cluster_last_r;
  logic                       cluster_last_top_r;
  logic                       single_seen_r;
  frame_t                     single_last_r;
  logic                       single_last_top_r;
  frame_t                     cluster_step;
  frame_t                     single_step;
  record_t [MAX_CLUSTERS-1:0] cluster_rec;
  record_t [MAX_CLUSTERS-1:0] position_rec;
  record_t [ NUM_SINGLES-1:0] single_rec;
  cfg_t                       cfg;

  logic                       busy;
  logic                       axis_tvalid;
  logic    [            63:0] axis_tdata;
  logic                       axis_tlast;
  logic    [  APB_DATA_W-1:0] mon_rdata;
  logic                       drop_event;
  logic                       trunc_event;

  frame_t                     watch_frame_r;
  logic                       watch_top_r;
  logic    [             2:0] watch_slot_r;
  logic                       watch_fed_r;
  logic                       beat;
  logic    [             8:0] word_type;
  logic                       is_header;
  logic                       is_record;
  logic                       is_trailer;
  frame_t                     record_frame;
  logic    [       KEY_W-1:0] record_key;
  logic                       in_event_r;
  frame_t                     event_frame_r;
  logic    [    WINDOW_W-1:0] before_r;
  logic    [    WINDOW_W-1:0] after_r;
  logic                       keyed_r;
  logic    [       KEY_W-1:0] last_key_r;
  logic    [             1:0] watch_count_r;
  frame_t                     window_first;
  frame_t                     window_offset;
  frame_t                     watch_offset;
  logic                       in_window;
  logic                       watch_in_window;
  logic                       is_watch;
  frame_t                     key_step;

  // Records carry their frame and place, so that each one can be told apart
  function automatic record_t make_cluster(input frame_t frame, input logic top,
                                           input logic [1:0] slot);
    record_t word;
    word = '0;
    word[63:55] = TYPE_CLUSTER;
    word[41] = !top;
    word[33:32] = slot;
    word[29:14] = frame;
    return word;
  endfunction

  function automatic record_t make_single(input frame_t frame, input logic top);
    record_t word;
    word = '0;
    word[63:55] = TYPE_SINGLE;
    word[51] = top;
    word[15:0] = frame;
    return word;
  endfunction

  // Order key: frame, then top clusters, bottom clusters and singles, top before bottom
  function automatic logic [KEY_W-1:0] record_order(input record_t word);
    if (word[63:55] == TYPE_CLUSTER) begin
      return {word[29:14], 1'b0, word[41], 1'b0, word[33:32]};
    end
    return {word[15:0], 1'b1, 3'b000, !word[51]};
  endfunction

  tct_readout u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_phase            (phase_r),
      .i_frame            (next_r),
      .i_rel_valid        (rel_valid),
      .i_rel_frame        (next_r),
      .i_synced           (started_r),
      .i_cluster_valid    (i_cluster_valid),
      .i_cluster_frame    (cluster_frame),
      .i_cluster_top      (i_cluster_top),
      .i_cluster_rec_valid(i_cluster_rec_valid),
      .i_cluster_rec      (cluster_rec),
      .i_position_rec     (position_rec),
      .i_polar_rec        ({MAX_CLUSTERS{TYPE_POLAR, 55'd0}}),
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
      .i_l1a_valid        (i_l1a_valid),
      .i_l1a_frame        (l1a_frame),
      .o_busy             (busy),
      .o_axis_tvalid      (axis_tvalid),
      .o_axis_tdata       (axis_tdata),
      .o_axis_tlast       (axis_tlast),
      .i_axis_tready      (i_axis_tready),
      .i_cfg              (cfg),
      .i_commit_pending   (1'b0),
      .i_commit_frame     ('0),
      .i_mon_snapshot     (1'b0),
      .i_mon_clear        (1'b0),
      .i_mon_addr         ('0),
      .o_mon_rdata        (mon_rdata),
      .o_drop_event       (drop_event),
      .o_trunc_event      (trunc_event)
  );

  assign cfg = '0;

  // Reset in the first cycle, then run synchronized from frame S in phase 0
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r == i_rst_n);

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      phase_r <= 1'b0;
      sync_frame_r <= i_sync_frame;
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

  // Deliver each half-frame of a released frame once, in order, before its write
  assign cluster_frame = last_rel_r - FRAME_W'(i_cluster_age);
  assign single_frame = last_rel_r - FRAME_W'(i_single_age);
  assign cluster_lag = cluster_frame - sync_frame_r;
  assign single_lag = single_frame - sync_frame_r;
  assign cluster_step = cluster_frame - cluster_last_r;
  assign single_step = single_frame - single_last_r;

  assume property (@(posedge i_clk) !i_cluster_valid || (released_any_r && !rel_valid
      && i_cluster_age >= 5'(EVAL_OFFSET) && i_cluster_age <= 5'(RECORD_AGE_MAX)
      && !cluster_lag[FRAME_W-1]
      && (!cluster_seen_r || (cluster_step != '0 && !cluster_step[FRAME_W-1])
      || (cluster_step == '0 && cluster_last_top_r && !i_cluster_top))));

  assume property (@(posedge i_clk) !i_single_valid || (released_any_r && !rel_valid
      && i_single_age >= 5'(EVAL_OFFSET) && i_single_age <= 5'(RECORD_AGE_MAX)
      && !single_lag[FRAME_W-1]
      && (!single_seen_r || (single_step != '0 && !single_step[FRAME_W-1])
      || (single_step == '0 && single_last_top_r && !i_single_top))));

  // Valid clusters are packed from slot 0
  assume property (@(posedge i_clk) (i_cluster_rec_valid & (i_cluster_rec_valid + 1'b1)) == '0);

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      cluster_seen_r <= 1'b0;
      single_seen_r  <= 1'b0;
    end else begin
      if (i_cluster_valid) begin
        cluster_seen_r <= 1'b1;
        cluster_last_r <= cluster_frame;
        cluster_last_top_r <= i_cluster_top;
      end
      if (i_single_valid) begin
        single_seen_r <= 1'b1;
        single_last_r <= single_frame;
        single_last_top_r <= i_single_top;
      end
    end
  end

  // Position records carry no frame, so the checks below pass over them
  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_cluster
    assign cluster_rec[slot]  = make_cluster(cluster_frame, i_cluster_top, 2'(slot));
    assign position_rec[slot] = {TYPE_POSITION, 55'd0};
  end

  for (genvar inst = 0; inst < NUM_SINGLES; inst++) begin : g_single
    assign single_rec[inst] = make_single(single_frame, i_single_top);
  end

  // Accept frames that have had their trigger word
  assign l1a_frame = last_rel_r - FRAME_W'(i_l1a_age);

  assume property (@(posedge i_clk) !i_l1a_valid || released_any_r);

  // Note whether the followed record was fed in
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_fed_r <= 1'b0;
    end else begin
      if (i_cluster_valid && !watch_slot_r[2] && cluster_frame == watch_frame_r
          && i_cluster_top == watch_top_r && i_cluster_rec_valid[watch_slot_r[1:0]]) begin
        watch_fed_r <= 1'b1;
      end
      if (i_single_valid && watch_slot_r[2] && single_frame == watch_frame_r
          && i_single_top == watch_top_r && i_single_fire[0]) begin
        watch_fed_r <= 1'b1;
      end
    end
  end

  // Take the event apart
  assign beat = axis_tvalid && i_axis_tready;
  assign word_type = axis_tdata[63:55];
  assign is_header = beat && word_type == TYPE_HEADER;
  assign is_trailer = beat && word_type == TYPE_TRAILER;
  assign is_record = beat && (word_type == TYPE_CLUSTER || word_type == TYPE_SINGLE);
  assign record_frame = (word_type == TYPE_CLUSTER) ? axis_tdata[29:14] : axis_tdata[15:0];
  assign record_key = record_order(axis_tdata);
  assign is_watch = is_record && (axis_tdata == (watch_slot_r[2] ? make_single(
      watch_frame_r, watch_top_r
  ) : make_cluster(
      watch_frame_r, watch_top_r, watch_slot_r[1:0]
  )));

  assign window_first = event_frame_r - FRAME_W'(before_r);
  assign window_offset = record_frame - window_first;
  assign in_window = window_offset <= FRAME_W'(before_r) + FRAME_W'(after_r);
  assign watch_offset = watch_frame_r - window_first;
  assign watch_in_window = watch_offset <= FRAME_W'(before_r) + FRAME_W'(after_r);
  assign key_step = record_key[KEY_W-1-:FRAME_W] - last_key_r[KEY_W-1-:FRAME_W];

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      in_event_r <= 1'b0;
      keyed_r <= 1'b0;
      watch_count_r <= '0;
    end else if (is_header) begin
      in_event_r <= 1'b1;
      event_frame_r <= axis_tdata[31:16];
      before_r <= axis_tdata[8+:WINDOW_W];
      after_r <= axis_tdata[0+:WINDOW_W];
      keyed_r <= 1'b0;
      watch_count_r <= '0;
    end else if (is_trailer) begin
      in_event_r <= 1'b0;
    end else if (is_record) begin
      keyed_r <= 1'b1;
      last_key_r <= record_key;
      if (is_watch && watch_count_r != 2'd3) begin
        watch_count_r <= watch_count_r + 2'd1;
      end
    end
  end

  // Records lie in the window of their event
  a_in_window :
  assert property (@(posedge i_clk) !started_r || !is_record || (in_event_r && in_window));

  // Records leave in ring order, so none twice
  a_in_order :
  assert property (@(posedge i_clk) !started_r || !is_record || !keyed_r
      || (key_step == '0 ? record_key[KEY_W-FRAME_W-1:0] > last_key_r[KEY_W-FRAME_W-1:0]
      : !key_step[FRAME_W-1]));

  // A complete event holds the followed record exactly once when it lies in the window
  a_complete :
  assert property (@(posedge i_clk) !started_r || !is_trailer || axis_tdata[54] || axis_tdata[53]
      || !watch_fed_r || !watch_in_window || watch_count_r == 2'd1);

endmodule

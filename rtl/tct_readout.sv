// Readout unit

module tct_readout
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Timebase
    input logic   i_phase,
    input frame_t i_frame,
    input logic   i_rel_valid,
    input frame_t i_rel_frame,
    input logic   i_synced,

    // Cluster and position records
    input logic                       i_cluster_valid,
    input frame_t                     i_cluster_frame,
    input logic                       i_cluster_top,
    input logic    [MAX_CLUSTERS-1:0] i_cluster_rec_valid,
    input record_t [MAX_CLUSTERS-1:0] i_cluster_rec,
    input record_t [MAX_CLUSTERS-1:0] i_position_rec,
    input record_t [MAX_CLUSTERS-1:0] i_polar_rec,

    // Singles records
    input logic                      i_single_valid,
    input frame_t                    i_single_frame,
    input logic                      i_single_top,
    input logic    [NUM_SINGLES-1:0] i_single_fire,
    input record_t [NUM_SINGLES-1:0] i_single_rec,

    // Pair records
    input logic                    i_pair_valid,
    input frame_t                  i_pair_frame,
    input logic    [NUM_PAIRS-1:0] i_pair_fire,
    input record_t [NUM_PAIRS-1:0] i_pair_rec,

    // Multiplicity and calibration records
    input logic        i_mc_valid,
    input frame_t      i_mc_frame,
    input logic        i_mult_fire,
    input record_t     i_mult_rec,
    input calib_fire_t i_calib_fire,
    input record_t     i_calib_rec,

    // L1 accepts
    input  logic   i_l1a_valid,
    input  frame_t i_l1a_frame,
    output logic   o_busy,

    // Event stream
    output logic        o_axis_tvalid,
    output logic [63:0] o_axis_tdata,
    output logic        o_axis_tlast,
    input  logic        i_axis_tready,

    // Configuration
    // verilator lint_off UNUSEDSIGNAL
    // Only the readout and run fields of the configuration are used here.
    input cfg_t   i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic   i_commit_pending,
    input frame_t i_commit_frame,

    // Monitoring
    input  logic                  i_mon_snapshot,
    input  logic                  i_mon_clear,
    input  logic                  i_mon_read,
    input  logic [APB_ADDR_W-1:0] i_mon_addr,
    output logic [APB_DATA_W-1:0] o_mon_rdata,

    // Interrupt events
    output logic o_drop_event,
    output logic o_trunc_event
);

  localparam logic [APB_ADDR_W-1:0] EVENT_COUNT_ADDR = MON_READOUT_BASE;
  localparam logic [APB_ADDR_W-1:0] DROP_COUNT_ADDR = MON_READOUT_BASE + APB_ADDR_W'(4);
  localparam logic [APB_ADDR_W-1:0] TRUNC_COUNT_ADDR = MON_READOUT_BASE + APB_ADDR_W'(8);

  // Registered inputs
  logic                                 phase;
  frame_t                               frame;
  logic                                 rel_valid;
  frame_t                               rel_frame;
  logic                                 synced;
  logic                                 cluster_valid;
  frame_t                               cluster_frame;
  logic                                 cluster_top;
  logic         [     MAX_CLUSTERS-1:0] cluster_rec_valid;
  record_t      [     MAX_CLUSTERS-1:0] cluster_rec;
  record_t      [     MAX_CLUSTERS-1:0] position_rec;
  record_t      [     MAX_CLUSTERS-1:0] polar_rec;
  logic                                 single_valid;
  frame_t                               single_frame;
  logic                                 single_top;
  logic         [      NUM_SINGLES-1:0] single_fire;
  record_t      [      NUM_SINGLES-1:0] single_rec;
  logic                                 pair_valid;
  frame_t                               pair_frame;
  logic         [        NUM_PAIRS-1:0] pair_fire;
  record_t      [        NUM_PAIRS-1:0] pair_rec;
  logic                                 mc_valid;
  frame_t                               mc_frame;
  logic                                 mult_fire;
  record_t                              mult_rec;
  calib_fire_t                          calib_fire;
  record_t                              calib_rec;
  logic                                 l1a_valid;
  frame_t                               l1a_frame;
  logic                                 axis_tready;
  cfg_readout_t                         cfg_readout;
  cfg_run_t                             cfg_run;
  logic                                 commit_pending;
  frame_t                               commit_frame;
  logic                                 mon_snapshot;
  logic                                 mon_clear;
  logic                                 mon_read;
  logic         [       APB_ADDR_W-1:0] mon_addr;

  // Reader to output stage
  logic                                 stream_valid;
  logic                                 stream_ready;
  record_t                              stream_data;
  logic                                 stream_last;
  logic                                 sent_valid;
  logic                                 sent_last;
  logic                                 sent_lost;

  // Write schedule
  logic         [WORD_READY_FRAMES-1:0] history_valid_r;
  logic         [WORD_READY_FRAMES-1:0] history_early_r;
  frame_t       [WORD_READY_FRAMES-1:0] history_frame_r;
  logic                                 rel_jump;
  logic         [          ALIGN_W-1:0] skip_count;
  logic                                 rel_seen_r;
  frame_t                               rel_next_r;
  frame_t                               release_read_r;
  logic                                 due;
  frame_t                               due_frame;
  logic                                 due_seen_r;
  frame_t                               due_last_r;
  frame_t                               due_lag;
  frame_t                               due_last_lag;
  logic                                 partner_due;
  logic                                 read_at_release;
  logic                                 read_at_due;

  // Gather to writer
  logic                                 read_valid;
  frame_t                               read_frame;
  logic                                 gather_valid;
  frame_t                               gather_frame;
  logic                                 gather_present;
  logic                                 gather_released;
  logic         [      FRAME_WORDS-1:0] gather_word_valid;
  record_t      [      FRAME_WORDS-1:0] gather_word;

  // Writer to ring
  logic                                 row_we;
  logic         [     INDEX_ADDR_W-1:0] row;
  logic         [       ROW_GROUPS-1:0] group_we;
  group_t       [       ROW_GROUPS-1:0] row_wdata;
  index_entry_t                         index_wdata;
  logic                                 step;
  frame_t                               step_frame;
  logic                                 written_valid;
  frame_t                               written_frame;
  logic         [     INDEX_FRAMES-1:0] row_written;

  // Reader to ring
  logic                                 group_re;
  logic         [     INDEX_ADDR_W-1:0] group_row;
  logic         [    GROUP_INDEX_W-1:0] group_index;
  group_t                               group_data;
  logic                                 index_re;
  logic         [     INDEX_ADDR_W-1:0] index_addr;
  index_entry_t [                  1:0] index_entry;

  // Queue and reader
  logic                                 drop;
  logic                                 head_valid;
  logic                                 head_ready;
  frame_t                               head_frame;
  logic                                 head_expired;
  logic                                 pop;
  logic                                 event_done;
  logic                                 event_flagged;
  logic                                 queue_busy;

  // Active configuration
  frame_t                               commit_lag;
  frame_t                               staged_lag;
  logic                                 cfg_capture;
  logic                                 captured_r;
  logic                                 staged_valid_r;
  frame_t                               staged_frame_r;
  cfg_readout_t                         staged_cfg_r;
  logic                                 cfg_switch;
  logic                                 cfg_switched_r;
  logic         [         WINDOW_W-1:0] before_r;
  logic         [         WINDOW_W-1:0] after_r;
  logic         [     WORD_LIMIT_W-1:0] word_limit_r;

  // Counters
  logic         [        COUNTER_W-1:0] event_count_r;
  logic         [        COUNTER_W-1:0] drop_count_r;
  logic         [        COUNTER_W-1:0] trunc_count_r;
  logic         [        COUNTER_W-1:0] event_snap_r;
  logic         [        COUNTER_W-1:0] drop_snap_r;
  logic         [        COUNTER_W-1:0] trunc_snap_r;
  logic         [       APB_DATA_W-1:0] mon_rdata_r;
  logic                                 drop_event_r;
  logic                                 trunc_event_r;

  tct_readout_input u_input (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_phase            (i_phase),
      .i_frame            (i_frame),
      .i_rel_valid        (i_rel_valid),
      .i_rel_frame        (i_rel_frame),
      .i_synced           (i_synced),
      .o_phase            (phase),
      .o_frame            (frame),
      .o_rel_valid        (rel_valid),
      .o_rel_frame        (rel_frame),
      .o_synced           (synced),
      .i_cluster_valid    (i_cluster_valid),
      .i_cluster_frame    (i_cluster_frame),
      .i_cluster_top      (i_cluster_top),
      .i_cluster_rec_valid(i_cluster_rec_valid),
      .i_cluster_rec      (i_cluster_rec),
      .i_position_rec     (i_position_rec),
      .i_polar_rec        (i_polar_rec),
      .o_cluster_valid    (cluster_valid),
      .o_cluster_frame    (cluster_frame),
      .o_cluster_top      (cluster_top),
      .o_cluster_rec_valid(cluster_rec_valid),
      .o_cluster_rec      (cluster_rec),
      .o_position_rec     (position_rec),
      .o_polar_rec        (polar_rec),
      .i_single_valid     (i_single_valid),
      .i_single_frame     (i_single_frame),
      .i_single_top       (i_single_top),
      .i_single_fire      (i_single_fire),
      .i_single_rec       (i_single_rec),
      .o_single_valid     (single_valid),
      .o_single_frame     (single_frame),
      .o_single_top       (single_top),
      .o_single_fire      (single_fire),
      .o_single_rec       (single_rec),
      .i_pair_valid       (i_pair_valid),
      .i_pair_frame       (i_pair_frame),
      .i_pair_fire        (i_pair_fire),
      .i_pair_rec         (i_pair_rec),
      .o_pair_valid       (pair_valid),
      .o_pair_frame       (pair_frame),
      .o_pair_fire        (pair_fire),
      .o_pair_rec         (pair_rec),
      .i_mc_valid         (i_mc_valid),
      .i_mc_frame         (i_mc_frame),
      .i_mult_fire        (i_mult_fire),
      .i_mult_rec         (i_mult_rec),
      .i_calib_fire       (i_calib_fire),
      .i_calib_rec        (i_calib_rec),
      .o_mc_valid         (mc_valid),
      .o_mc_frame         (mc_frame),
      .o_mult_fire        (mult_fire),
      .o_mult_rec         (mult_rec),
      .o_calib_fire       (calib_fire),
      .o_calib_rec        (calib_rec),
      .i_l1a_valid        (i_l1a_valid),
      .i_l1a_frame        (i_l1a_frame),
      .i_axis_tready      (i_axis_tready),
      .o_l1a_valid        (l1a_valid),
      .o_l1a_frame        (l1a_frame),
      .o_axis_tready      (axis_tready),
      .i_cfg_readout      (i_cfg.readout),
      .i_cfg_run          (i_cfg.run),
      .i_commit_pending   (i_commit_pending),
      .i_commit_frame     (i_commit_frame),
      .o_cfg_readout      (cfg_readout),
      .o_cfg_run          (cfg_run),
      .o_commit_pending   (commit_pending),
      .o_commit_frame     (commit_frame),
      .i_mon_snapshot     (i_mon_snapshot),
      .i_mon_clear        (i_mon_clear),
      .i_mon_read         (i_mon_read),
      .i_mon_addr         (i_mon_addr),
      .o_mon_snapshot     (mon_snapshot),
      .o_mon_clear        (mon_clear),
      .o_mon_read         (mon_read),
      .o_mon_addr         (mon_addr)
  );

  // Keep each release for 30 frames, so that frame F comes due in cycle T_F + 60
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_valid_r <= '0;
    end else if (!phase) begin
      history_valid_r <= {history_valid_r[WORD_READY_FRAMES-2:0], rel_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!phase) begin
      history_frame_r <= {history_frame_r[WORD_READY_FRAMES-2:0], rel_frame};
    end
  end

  // Mark the frames whose F + 30 a jump of d frames releases early, which are those released fewer
  // than 30 - d frames before the jump. The F + 30 of the older ones is passed over.
  assign rel_jump   = rel_valid && rel_seen_r && (rel_frame != rel_next_r);
  assign skip_count = ALIGN_W'(rel_frame - rel_next_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_early_r <= '0;
    end else if (!phase) begin
      history_early_r[0] <= 1'b0;
      for (int stage = 0; stage < WORD_READY_FRAMES - 1; stage++) begin
        history_early_r[stage+1] <= history_early_r[stage] ||
            (rel_jump && (skip_count < ALIGN_W'(WORD_READY_FRAMES - stage)));
      end
    end
  end

  // Track the next release in order and the frame it completes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_seen_r <= 1'b0;
    end else if (rel_valid) begin
      rel_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_valid) begin
      rel_next_r <= rel_frame + 1'b1;
      release_read_r <= rel_frame + FRAME_W'(1) - FRAME_W'(WORD_READY_FRAMES);
    end
  end

  // Track the newest frame due
  assign due = !phase && history_valid_r[WORD_READY_FRAMES-1];
  assign due_frame = history_frame_r[WORD_READY_FRAMES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_seen_r <= 1'b0;
    end else if (due) begin
      due_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (due) begin
      due_last_r <= due_frame;
    end
  end

  // Read frame F at the release of F + 30 once F is due, or when F comes due if a lowered
  // ALIGN_DELAY released F + 30 early. A jump release never completes a frame that is due, and a
  // frame whose F + 30 was passed over is never read.
  assign due_lag = due_frame - release_read_r;
  assign due_last_lag = due_last_r - release_read_r;
  assign partner_due = due ? !due_lag[FRAME_W-1] : due_seen_r && !due_last_lag[FRAME_W-1];
  assign read_at_release = rel_valid && !rel_jump && partner_due;
  assign read_at_due = due && history_early_r[WORD_READY_FRAMES-1];
  assign read_valid = read_at_release || read_at_due;
  assign read_frame = read_at_due ? due_frame : release_read_r;

  tct_readout_gather u_gather (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rel_valid        (rel_valid),
      .i_rel_frame        (rel_frame),
      .i_cluster_valid    (cluster_valid),
      .i_cluster_frame    (cluster_frame),
      .i_cluster_top      (cluster_top),
      .i_cluster_rec_valid(cluster_rec_valid),
      .i_cluster_rec      (cluster_rec),
      .i_position_rec     (position_rec),
      .i_polar_rec        (polar_rec),
      .i_single_valid     (single_valid),
      .i_single_frame     (single_frame),
      .i_single_top       (single_top),
      .i_single_fire      (single_fire),
      .i_single_rec       (single_rec),
      .i_pair_valid       (pair_valid),
      .i_pair_frame       (pair_frame),
      .i_pair_fire        (pair_fire),
      .i_pair_rec         (pair_rec),
      .i_mc_valid         (mc_valid),
      .i_mc_frame         (mc_frame),
      .i_mult_fire        (mult_fire),
      .i_mult_rec         (mult_rec),
      .i_calib_fire       (calib_fire),
      .i_calib_rec        (calib_rec),
      .i_read_valid       (read_valid),
      .i_read_frame       (read_frame),
      .o_frame_valid      (gather_valid),
      .o_frame            (gather_frame),
      .o_frame_present    (gather_present),
      .o_frame_released   (gather_released),
      .o_word_valid       (gather_word_valid),
      .o_word             (gather_word)
  );

  tct_readout_writer u_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_phase         (phase),
      .i_frame_valid   (gather_valid),
      .i_frame         (gather_frame),
      .i_frame_present (gather_present),
      .i_frame_released(gather_released),
      .i_word_valid    (gather_word_valid),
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

  tct_readout_ring u_ring (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_phase      (phase),
      .i_row_we     (row_we),
      .i_row        (row),
      .i_group_we   (group_we),
      .i_row_wdata  (row_wdata),
      .i_index_wdata(index_wdata),
      .i_group_re   (group_re),
      .i_group_row  (group_row),
      .i_group_index(group_index),
      .o_group      (group_data),
      .i_index_re   (index_re),
      .i_index_addr (index_addr),
      .o_index_entry(index_entry)
  );

  // Take the shadow when the write of frame C starts, while the commit is still pending, and
  // switch when frame C reaches the ring. Pending clears before the write completes, except where
  // a lowered ALIGN_DELAY skips frames, so the shadow is taken once per commit, and the switch
  // waits for a frame that is written, not one that is only stepped over.
  assign commit_lag  = read_frame - commit_frame;
  assign cfg_capture = read_valid && commit_pending && !captured_r && !commit_lag[FRAME_W-1];
  assign staged_lag  = step_frame - staged_frame_r;
  assign cfg_switch  = step && row_we && staged_valid_r && !staged_lag[FRAME_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !commit_pending) begin
      captured_r <= 1'b0;
    end else if (cfg_capture) begin
      captured_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_valid_r <= 1'b0;
    end else if (cfg_capture) begin
      staged_valid_r <= 1'b1;
    end else if (cfg_switch) begin
      staged_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cfg_capture) begin
      staged_frame_r <= read_frame;
      staged_cfg_r   <= cfg_readout;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      before_r <= WINDOW_W'(RESET_BEFORE);
      after_r <= WINDOW_W'(RESET_AFTER);
      word_limit_r <= WORD_LIMIT_W'(RESET_WORD_LIMIT);
      cfg_switched_r <= 1'b0;
    end else begin
      cfg_switched_r <= cfg_switch;
      if (cfg_switch) begin
        before_r <= staged_cfg_r.before_frames;
        after_r <= staged_cfg_r.after_frames;
        word_limit_r <= staged_cfg_r.word_limit;
      end
    end
  end

  tct_readout_queue u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_l1a_valid     (l1a_valid),
      .i_l1a_frame     (l1a_frame),
      .o_drop          (drop),
      .o_busy          (queue_busy),
      .i_written_valid (written_valid),
      .i_written_frame (written_frame),
      .i_row_we        (row_we),
      .i_row_frame     (step_frame),
      .i_after         (after_r),
      .i_after_switched(cfg_switched_r),
      .o_head_valid    (head_valid),
      .o_head_ready    (head_ready),
      .o_head_frame    (head_frame),
      .o_head_expired  (head_expired),
      .i_pop           (pop)
  );

  tct_readout_reader u_reader (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_phase        (phase),
      .i_head_valid   (head_valid),
      .i_head_ready   (head_ready),
      .i_head_frame   (head_frame),
      .i_head_expired (head_expired),
      .o_pop          (pop),
      .i_l1a_drop     (drop),
      .i_row_we       (row_we),
      .i_row          (row),
      .i_row_written  (row_written),
      .i_before       (before_r),
      .i_after        (after_r),
      .i_word_limit   (word_limit_r),
      .o_group_re     (group_re),
      .o_group_row    (group_row),
      .o_group_index  (group_index),
      .i_group        (group_data),
      .o_index_re     (index_re),
      .o_index_addr   (index_addr),
      .i_index_entry  (index_entry),
      .o_axis_tvalid  (stream_valid),
      .o_axis_tdata   (stream_data),
      .o_axis_tlast   (stream_last),
      .i_axis_tready  (stream_ready),
      .o_event_done   (event_done),
      .o_event_flagged(event_flagged)
  );

  tct_readout_output u_output (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (stream_valid),
      .o_ready      (stream_ready),
      .i_data       (stream_data),
      .i_last       (stream_last),
      .o_axis_tvalid(o_axis_tvalid),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tlast (o_axis_tlast),
      .i_axis_tready(i_axis_tready),
      .o_sent_valid (sent_valid),
      .o_sent_last  (sent_last),
      .o_sent_lost  (sent_lost)
  );

  // Feed the busy rule with the accepts and the stream as seen at the pins, both one cycle late, so
  // that it runs one cycle behind the pins throughout
  tct_readout_busy u_busy (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_take         (l1a_valid && !drop),
      .i_take_frame   (l1a_frame),
      .i_queue_busy   (queue_busy),
      .o_busy         (o_busy),
      .i_axis_tvalid  (sent_valid),
      .i_axis_tready  (axis_tready),
      .i_axis_tlast   (sent_last),
      .i_axis_lost    (sent_lost),
      .i_before       (before_r),
      .i_after        (after_r),
      .i_word_limit   (word_limit_r),
      .i_cfg_run      (cfg_run),
      .i_cfg_capture  (cfg_capture),
      .i_cfg_switch   (cfg_switch),
      .i_frame        (frame),
      .i_written_valid(written_valid),
      .i_written_frame(written_frame),
      .i_cfg_pending  (commit_pending || staged_valid_r)
  );

  // Count events, drops and flagged events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_count_r <= '0;
      drop_count_r  <= '0;
      trunc_count_r <= '0;
      event_snap_r  <= '0;
      drop_snap_r   <= '0;
      trunc_snap_r  <= '0;
    end else begin
      event_count_r <= (mon_clear ? '0 : event_count_r) + COUNTER_W'(event_done);
      drop_count_r  <= (mon_clear ? '0 : drop_count_r) + COUNTER_W'(drop);
      trunc_count_r <= (mon_clear ? '0 : trunc_count_r) + COUNTER_W'(event_done && event_flagged);
      if (mon_snapshot) begin
        event_snap_r <= event_count_r;
        drop_snap_r  <= drop_count_r;
        trunc_snap_r <= trunc_count_r;
      end
    end
  end

  // Read back the snapshots only in the cycle after a registered setup. The address arrives one
  // cycle late, and an address still held on the bus would otherwise put a stale count on the
  // merged read data of the next transfer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mon_rdata_r <= '0;
    end else if (!mon_read) begin
      mon_rdata_r <= '0;
    end else begin
      unique case (mon_addr)
        EVENT_COUNT_ADDR: mon_rdata_r <= event_snap_r;
        DROP_COUNT_ADDR: mon_rdata_r <= drop_snap_r;
        TRUNC_COUNT_ADDR: mon_rdata_r <= trunc_snap_r;
        default: mon_rdata_r <= '0;
      endcase
    end
  end

  // Interrupt events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_event_r  <= 1'b0;
      trunc_event_r <= 1'b0;
    end else begin
      drop_event_r  <= drop;
      trunc_event_r <= event_done && event_flagged;
    end
  end

  assign o_mon_rdata   = mon_rdata_r;
  assign o_drop_event  = drop_event_r;
  assign o_trunc_event = trunc_event_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Releases come in phase 0 after sync
  a_release_phase :
  assert property (rel_valid |-> !phase && synced);

  a_inputs_known :
  assert property (!$isunknown(
      {
        rel_valid,
        cluster_valid,
        single_valid,
        pair_valid,
        mc_valid,
        l1a_valid,
        axis_tready,
        mon_snapshot,
        mon_clear
      }
  ));

  // One switch per commit, told apart by the commit frame taken at each capture
  frame_t capture_commit_r;
  frame_t switch_commit_r;
  logic   switched_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switched_r <= 1'b0;
    end else begin
      if (cfg_capture) begin
        capture_commit_r <= commit_frame;
      end
      if (cfg_switch) begin
        switch_commit_r <= capture_commit_r;
        switched_r <= 1'b1;
      end
    end
  end

  a_one_switch_per_commit :
  assert property (cfg_switch && switched_r |-> capture_commit_r != switch_commit_r);

  // Shadow values hold while a commit is pending
  a_cfg_stable :
  assert property (commit_pending && $past(commit_pending) |-> $stable(cfg_readout));

  // Frames are read in order, each by one path
  logic   read_seen_r;
  frame_t read_last_r;
  frame_t read_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_seen_r <= 1'b0;
    end else if (read_valid) begin
      read_seen_r <= 1'b1;
      read_last_r <= read_frame;
    end
  end

  assign read_last = read_valid ? read_frame : read_last_r;

  function automatic logic ahead_of(input frame_t later, input frame_t last);
    frame_t lead;
    lead = later - last;
    return !lead[FRAME_W-1] && (lead != '0);
  endfunction

  a_read_one_path :
  assert property (!(read_at_release && read_at_due));

  a_read_order :
  assert property (read_valid && read_seen_r |-> ahead_of(read_frame, read_last_r));

  // Records reach the gather before the read of their frame, which cannot see a write of its own
  // cycle
  a_cluster_before_read :
  assert property (cluster_valid && (read_seen_r || read_valid) |-> ahead_of(
      cluster_frame, read_last
  ));

  a_single_before_read :
  assert property (single_valid && (read_seen_r || read_valid) |-> ahead_of(
      single_frame, read_last
  ));

  a_pair_before_read :
  assert property (pair_valid && (read_seen_r || read_valid) |-> ahead_of(pair_frame, read_last));

  a_mc_before_read :
  assert property (mc_valid && (read_seen_r || read_valid) |-> ahead_of(mc_frame, read_last));
`endif

endmodule

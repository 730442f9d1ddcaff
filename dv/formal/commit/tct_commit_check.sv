// Commit proof harness

module tct_commit_check
  import tct_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_psel,
    input logic                    i_penable,
    input logic                    i_pwrite,
    input logic   [APB_ADDR_W-1:0] i_paddr,
    input logic   [APB_DATA_W-1:0] i_pwdata,
    input logic   [           3:0] i_pstrb,
    input logic                    i_sync,
    input frame_t                  i_sync_frame,
    input logic                    i_release,
    input logic   [           6:0] i_skip
);

  localparam int SKIP_MAX = ALIGN_DELAY_MAX - ALIGN_DELAY_MIN;

  function automatic logic frame_after(input frame_t frame, input frame_t target);
    return frame_reached(frame, target) && (frame != target);
  endfunction
  localparam energy_t THRESHOLD_RESET = E_W'(100);
  localparam logic [K_W-1:0] WINDOW_RESET = K_W'(4);

  logic                         started_r = 1'b0;
  logic                         phase_r;
  logic                         synced_r;
  frame_t                       sync_frame_r;
  frame_t                       next_r;
  logic                         skip_allowed_r;
  logic                         rel_valid;
  frame_t                       rel_frame;
  frame_t                       rel_next;
  frame_t                       rel_lag;
  logic                         unit_rel_valid_r;
  frame_t                       unit_rel_frame_r;
  logic                         setup_r;
  logic                         write_r;
  logic       [ APB_ADDR_W-1:0] addr_r;
  logic       [ APB_DATA_W-1:0] wdata_r;
  logic       [            3:0] strb_r;

  logic       [ APB_DATA_W-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;
  cfg_t                         cfg;
  logic                         pending;
  frame_t                       commit_frame;
  logic                         out_enable;
  logic                         tbl_we;
  logic       [TBL_INDEX_W-1:0] tbl_addr;
  logic       [ APB_DATA_W-1:0] tbl_wdata;
  logic       [TBL_INDEX_W-1:0] tbl_raddr;
  logic                         mon_snapshot;
  logic                         mon_clear;
  logic       [ APB_ADDR_W-1:0] mon_addr;

  logic                         seed_valid;
  frame_t                       seed_frame;
  logic                         seed_top;
  logic       [ HALF_XTALS-1:0] seed_map;
  seed_data_t [ HALF_XTALS-1:0] seed_data;
  logic                         seed_err;

  logic                         pending_r;
  logic                         waiting_r;
  frame_t                       model_frame_r;
  energy_t                      new_threshold_r;
  logic       [        K_W-1:0] new_window_r;
  energy_t                      threshold_r;
  logic       [        K_W-1:0] window_r;
  frame_t                       candidate;
  frame_t                       since_commit;
  logic                         takes_new;
  energy_t                      expected_threshold;
  logic       [        K_W-1:0] expected_window;

  // Trigger output unit
  localparam logic [LATENCY_W-1:0] TRIG_LATENCY_RESET = LATENCY_W'(256);

  logic                                     trig_valid;
  logic   [  TRIG_BITS-1:0]                 trig_word;
  frame_t                                   trig_frame;
  logic                                     trig_late;
  logic                                     trig_late_event;
  logic                                     trig_source_valid;
  logic   [NUM_SOURCES-1:0]                 trig_source;
  logic   [ APB_DATA_W-1:0]                 trig_mon_rdata;
  logic                                     rel_seen_r;
  logic   [  TRIG_BITS-1:0][     SRC_W-1:0] trig_map_r;
  logic   [  TRIG_BITS-1:0][PRESCALE_W-1:0] trig_prescale_r;
  logic   [  LATENCY_W-1:0]                 trig_latency_r;
  logic                                     trig_takes_new;
  frame_t                                   trig_lag;
  frame_t                                   trig_since_commit;
  frame_t                                   trig_behind;
  frame_t                                   trig_gap;

  // Multiplicity and calibration unit
  localparam cfg_t CFG_RESET = cfg_reset();

  typedef struct packed {
    cfg_mult_t mult;
    logic      hodo_top_enable;
    logic      hodo_bottom_enable;
  } mc_cluster_cfg_t;

  logic            mc_valid;
  frame_t          mc_frame;
  logic            mc_mult_fire;
  record_t         mc_mult_rec;
  calib_fire_t     mc_calib_fire;
  record_t         mc_calib_rec;
  logic            cl_top_r;
  logic            cl_bottom_r;
  frame_t          cl_frame_r;
  logic            mc_rel_waiting_r;
  logic            mc_cl_waiting_r;
  cfg_calib_t      mc_rel_model_r;
  mc_cluster_cfg_t mc_cl_model_r;
  mc_cluster_cfg_t mc_cl_new;
  logic            mc_rel_takes_new;
  logic            mc_cl_takes_new;

  // Hodoscope unit
  localparam int HODO_MATCH_W = 2 * TILES * TILES;
  localparam int HODO_RANGE_W = NUM_TILES * 2 * COL_W;

  logic                           hodo_valid;
  frame_t                         hodo_frame;
  logic                           hodo_top;
  logic        [MAX_CLUSTERS-1:0] hodo_cluster_valid;
  cluster_t    [MAX_CLUSTERS-1:0] hodo_cluster;
  hodo_flags_t [MAX_CLUSTERS-1:0] hodo_flags;
  logic        [ HODO_LAYERS-1:0] hodo_layer;
  logic        [  APB_DATA_W-1:0] hodo_tbl_rdata;
  logic                           hodo_rel_waiting_r;
  logic                           hodo_tbl_waiting_r;
  cfg_hodo_t                      hodo_rel_model_r;
  logic        [HODO_MATCH_W-1:0] hodo_match_model_r;
  logic        [HODO_RANGE_W-1:0] hodo_range_model_r;
  logic        [HODO_MATCH_W-1:0] hodo_match_expected_r;
  logic        [HODO_RANGE_W-1:0] hodo_range_expected_r;
  logic                           hodo_rel_takes_new;
  logic                           hodo_tbl_takes_new;

  // Singles unit
  logic                           single_valid;
  frame_t                         single_frame;
  logic                           single_top;
  logic        [ NUM_SINGLES-1:0] single_fire;
  record_t     [ NUM_SINGLES-1:0] single_record;
  logic                           single_waiting_r;
  logic                           single_takes_new;

  // Histogram unit
  logic        [  APB_DATA_W-1:0] hist_mon_rdata;
  logic                           hist_waiting_r;
  cfg_hist_t                      hist_model_r;
  logic                           hist_takes_new;

  tct_csr u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (3'b000),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .i_frame         (next_r),
      .i_phase         (phase_r),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_rel_next      (rel_next),
      .i_synced        (synced_r),
      .i_sync_frame    (sync_frame_r),
      .i_sync_mismatch (1'b0),
      .i_link_locked   ('0),
      .i_tbl_rdata     ('0),
      .i_mon_rdata     ('0),
      .i_evt_align_err (1'b0),
      .i_evt_overflow  (1'b0),
      .i_evt_late      (1'b0),
      .i_evt_l1a_drop  (1'b0),
      .i_evt_trunc     (1'b0),
      .i_src_valid     (1'b0),
      .i_src           ('0),
      .o_cfg           (cfg),
      .o_commit_pending(pending),
      .o_commit_frame  (commit_frame),
      .o_out_enable    (out_enable),
      .o_tbl_we        (tbl_we),
      .o_tbl_addr      (tbl_addr),
      .o_tbl_wdata     (tbl_wdata),
      .o_tbl_raddr     (tbl_raddr),
      .o_mon_snapshot  (mon_snapshot),
      .o_mon_clear     (mon_clear),
      .o_mon_addr      (mon_addr),
      .o_mon_read      ()
  );

  // Give the halves of each evaluated frame in the two cycles after its unit release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cl_top_r    <= 1'b0;
      cl_bottom_r <= 1'b0;
    end else begin
      cl_top_r    <= unit_rel_valid_r;
      cl_bottom_r <= cl_top_r;
    end
    if (unit_rel_valid_r) begin
      cl_frame_r <= unit_rel_frame_r - FRAME_W'(EVAL_OFFSET);
    end
  end

`ifdef TCT_COMMIT_HODO
  // The unit sees each release one cycle late, as the link receiver delivers it, and the two
  // halves of each evaluated frame in the two cycles after that, in release order. Its tables are
  // written by the register block.
  tct_hodo u_hodo (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rel_valid     (unit_rel_valid_r),
      .i_rel_frame     (unit_rel_frame_r),
      .i_rel_tile      ('0),
      .i_valid         (cl_top_r || cl_bottom_r),
      .i_frame         (cl_frame_r),
      .i_top           (cl_top_r),
      .i_cluster_valid ('0),
      .i_cluster       ('0),
      .i_cfg           (cfg),
      .i_commit_pending(pending),
      .i_commit_frame  (commit_frame),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .i_tbl_raddr     (tbl_raddr),
      .o_tbl_rdata     (hodo_tbl_rdata),
      .o_valid         (hodo_valid),
      .o_frame         (hodo_frame),
      .o_top           (hodo_top),
      .o_cluster_valid (hodo_cluster_valid),
      .o_cluster       (hodo_cluster),
      .o_flags         (hodo_flags),
      .o_layer         (hodo_layer)
  );
`endif

`ifdef TCT_COMMIT_HIST
  // The unit takes the same halves as the hodoscope unit
  tct_hist u_hist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bank_rst_n    ({RESET_HIST_BANKS{i_rst_n}}),
      .i_valid         (cl_top_r || cl_bottom_r),
      .i_frame         (cl_frame_r),
      .i_cluster_valid ('0),
      .i_cluster       ('0),
      .i_cfg           (cfg),
      .i_commit_pending(pending),
      .i_commit_frame  (commit_frame),
      .i_mon_clear     (mon_clear),
      .i_mon_read      (1'b0),
      .i_mon_addr      (mon_addr),
      .o_mon_rdata     (hist_mon_rdata)
  );
`endif

`ifdef TCT_COMMIT_SINGLE
  // The unit takes the same halves as the hodoscope unit
  tct_single u_single (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (cl_top_r || cl_bottom_r),
      .i_frame         (cl_frame_r),
      .i_top           (cl_top_r),
      .i_cluster_valid ('0),
      .i_cluster       ('0),
      .i_hodo          ('0),
      .i_cfg           (cfg),
      .i_commit_pending(pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (single_valid),
      .o_frame         (single_frame),
      .o_top           (single_top),
      .o_fire          (single_fire),
      .o_record        (single_record)
  );
`endif

`ifdef TCT_COMMIT_MULT_CALIB
  // The unit takes the same release and halves as the hodoscope unit
  tct_mult_calib u_mc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rel_valid     (unit_rel_valid_r),
      .i_rel_frame     (unit_rel_frame_r),
      .i_rel_aux       ('0),
      .i_rel_err       (1'b0),
      .i_valid         (cl_top_r || cl_bottom_r),
      .i_frame         (cl_frame_r),
      .i_top           (cl_top_r),
      .i_cluster_valid ('0),
      .i_cluster       ('0),
      .i_layer         ('0),
      .i_cfg           (cfg),
      .i_commit_pending(pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (mc_valid),
      .o_frame         (mc_frame),
      .o_mult_fire     (mc_mult_fire),
      .o_mult_rec      (mc_mult_rec),
      .o_calib_fire    (mc_calib_fire),
      .o_calib_rec     (mc_calib_rec)
  );
`elsif TCT_COMMIT_TRIG
  // The trigger output unit takes the releases of the timebase directly
  tct_trig_out u_trig (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_phase         (phase_r),
      .i_frame         (next_r),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_sync_frame    (sync_frame_r),
      .i_synced        (synced_r),
      .i_align_delay   (cfg.run.align_delay),
      .i_single_valid  (1'b0),
      .i_single_frame  ('0),
      .i_single_top    (1'b0),
      .i_single_fire   ('0),
      .i_pair_valid    (1'b0),
      .i_pair_frame    ('0),
      .i_pair_fire     ('0),
      .i_mc_valid      (1'b0),
      .i_mc_frame      ('0),
      .i_mult_fire     (1'b0),
      .i_calib_fire    ('0),
      .i_cfg           (cfg),
      .i_commit_pending(pending),
      .i_commit_frame  (commit_frame),
      .i_out_enable    (out_enable),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_trig_valid    (trig_valid),
      .o_trig_word     (trig_word),
      .o_trig_frame    (trig_frame),
      .o_trig_late     (trig_late),
      .o_late_event    (trig_late_event),
      .o_source_valid  (trig_source_valid),
      .o_source        (trig_source),
      .o_mon_rdata     (trig_mon_rdata)
  );
`elsif TCT_COMMIT_HODO
`elsif TCT_COMMIT_SINGLE
`elsif TCT_COMMIT_HIST
`else
  // The seed finder sees each release one cycle late, as the link receiver delivers it
  tct_seed u_seed (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_history_rst_n (i_rst_n),
      .i_phase         (!phase_r),
      .i_rel_valid     (unit_rel_valid_r),
      .i_rel_frame     (unit_rel_frame_r),
      .i_rel_energy    ('0),
      .i_rel_err       (1'b0),
      .i_cfg           (cfg),
      .i_commit_pending(pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (seed_valid),
      .o_frame         (seed_frame),
      .o_top           (seed_top),
      .o_seed          (seed_map),
      .o_data          (seed_data),
      .o_err           (seed_err)
  );
`endif

  // Reset in the first cycle only
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r == i_rst_n);

  // Keep APB transfers legal, a setup cycle then an access cycle with the same request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= 1'b0;
    end else begin
      setup_r <= i_psel && !i_penable;
    end
    write_r <= i_pwrite;
    addr_r  <= i_paddr;
    wdata_r <= i_pwdata;
    strb_r  <= i_pstrb;
  end

  assume property (@(posedge i_clk) !i_penable || (i_psel && setup_r));

  assume property (@(posedge i_clk) !setup_r || (i_psel && i_penable && i_pwrite == write_r
      && i_paddr == addr_r && i_pwdata == wdata_r && i_pstrb == strb_r));

  // Follow the timebase, one release per frame in phase 0 from the sync frame on
  // A commit that lowers ALIGN_DELAY makes the release after frame C skip frames. A skip is
  // allowed at every other release from C on while the commit is pending, which covers that case.
  assign rel_lag   = rel_frame - commit_frame;
  assign rel_valid = synced_r && !phase_r && i_release;
`ifdef TCT_COMMIT_TRIG
  // A lowered ALIGN_DELAY skips frames once, at the release after the release of frame C
  assign rel_frame = next_r + ((pending && skip_allowed_r && u_csr.reached_r
      && u_csr.hold_count_r == '0)
      ? FRAME_W'(i_skip) : '0);
`else
  assign rel_frame = next_r + (skip_allowed_r ? FRAME_W'(i_skip) : '0);
`endif
  assign rel_next = rel_valid ? rel_frame : next_r;

  assume property (@(posedge i_clk) !rel_valid || !skip_allowed_r || i_skip <= 7'(SKIP_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
      synced_r <= 1'b0;
      sync_frame_r <= '0;
      next_r <= '0;
      skip_allowed_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
      if (!synced_r && i_sync && !phase_r) begin
        synced_r <= 1'b1;
        sync_frame_r <= i_sync_frame;
        next_r <= i_sync_frame;
      end
      if (rel_valid) begin
        next_r <= rel_frame + FRAME_W'(1);
        skip_allowed_r <= pending && !skip_allowed_r && !rel_lag[FRAME_W-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_rel_valid_r <= 1'b0;
    end else begin
      unit_rel_valid_r <= rel_valid;
    end
    unit_rel_frame_r <= rel_frame;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= 1'b0;
      rel_seen_r <= 1'b0;
    end else begin
      pending_r <= pending;
      if (rel_valid) begin
        rel_seen_r <= 1'b1;
      end
    end
  end

`ifdef TCT_COMMIT_HIST
  // Model the settings of each evaluated frame, the committed ones from frame C on
  assign hist_takes_new = hist_waiting_r && frame_reached(cl_frame_r, commit_frame);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_waiting_r <= 1'b0;
      hist_model_r   <= CFG_RESET.hist;
    end else if (pending && !pending_r) begin
      hist_waiting_r <= 1'b1;
    end else if ((cl_top_r || cl_bottom_r) && hist_takes_new) begin
      hist_waiting_r <= 1'b0;
      hist_model_r   <= cfg.hist;
    end
  end
`elsif TCT_COMMIT_SINGLE
  // Model the switch point, the first frame at or after C
  assign single_takes_new = single_waiting_r && frame_reached(cl_frame_r, commit_frame);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      single_waiting_r <= 1'b0;
    end else if (pending && !pending_r) begin
      single_waiting_r <= 1'b1;
    end else if ((cl_top_r || cl_bottom_r) && single_takes_new) begin
      single_waiting_r <= 1'b0;
    end
  end
`elsif TCT_COMMIT_HODO
  // Model the configuration of each release and the tables of each evaluated frame. Both take the
  // committed values from frame C on.
  assign hodo_rel_takes_new = hodo_rel_waiting_r && frame_reached(unit_rel_frame_r, commit_frame);
  assign hodo_tbl_takes_new = hodo_tbl_waiting_r && frame_reached(cl_frame_r, commit_frame);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hodo_rel_waiting_r <= 1'b0;
      hodo_tbl_waiting_r <= 1'b0;
      hodo_rel_model_r   <= CFG_RESET.hodo;
      hodo_match_model_r <= '0;
      hodo_range_model_r <= '0;
    end else begin
      if (pending && !pending_r) begin
        hodo_rel_waiting_r <= 1'b1;
        hodo_tbl_waiting_r <= 1'b1;
      end else begin
        if (unit_rel_valid_r && hodo_rel_takes_new) begin
          hodo_rel_waiting_r <= 1'b0;
          hodo_rel_model_r   <= cfg.hodo;
        end
        if ((cl_top_r || cl_bottom_r) && hodo_tbl_takes_new) begin
          hodo_tbl_waiting_r <= 1'b0;
          hodo_match_model_r <= u_hodo.match_shadow_r;
          hodo_range_model_r <= u_hodo.range_shadow_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hodo_match_expected_r <= hodo_tbl_takes_new ? u_hodo.match_shadow_r : hodo_match_model_r;
    hodo_range_expected_r <= hodo_tbl_takes_new ? u_hodo.range_shadow_r : hodo_range_model_r;
  end
`elsif TCT_COMMIT_MULT_CALIB
  // Model the configuration of each release and of each evaluated frame. Both sides take the
  // committed configuration from frame C on.
  assign mc_cl_new = '{
          mult: cfg.mult,
          hodo_top_enable: cfg.calib.hodo_top_enable,
          hodo_bottom_enable: cfg.calib.hodo_bottom_enable
      };
  assign mc_rel_takes_new = mc_rel_waiting_r && frame_reached(unit_rel_frame_r, commit_frame);
  assign mc_cl_takes_new = mc_cl_waiting_r && frame_reached(cl_frame_r, commit_frame);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mc_rel_waiting_r <= 1'b0;
      mc_cl_waiting_r <= 1'b0;
      mc_rel_model_r <= CFG_RESET.calib;
      mc_cl_model_r <= '{
          mult: CFG_RESET.mult,
          hodo_top_enable: CFG_RESET.calib.hodo_top_enable,
          hodo_bottom_enable: CFG_RESET.calib.hodo_bottom_enable
      };
    end else begin
      if (pending && !pending_r) begin
        mc_rel_waiting_r <= 1'b1;
        mc_cl_waiting_r  <= 1'b1;
      end else begin
        if (unit_rel_valid_r && mc_rel_takes_new) begin
          mc_rel_waiting_r <= 1'b0;
          mc_rel_model_r   <= cfg.calib;
        end
        if (cl_top_r && mc_cl_takes_new) begin
          mc_cl_waiting_r <= 1'b0;
          mc_cl_model_r   <= mc_cl_new;
        end
      end
    end
  end
`elsif TCT_COMMIT_TRIG
  // Model the configuration that each finalized frame must use. The unit finalizes frame P, its
  // pointer, when DUE is set, and frames from C on take the committed configuration.
  assign trig_takes_new = waiting_r && frame_reached(u_trig.ptr_r, commit_frame);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
      for (int bit_index = 0; bit_index < TRIG_BITS; bit_index++) begin
        trig_map_r[bit_index] <= SRC_W'(SRC_NONE);
      end
      trig_prescale_r <= '0;
      trig_latency_r  <= TRIG_LATENCY_RESET;
    end else begin
      if (pending && !pending_r) begin
        waiting_r <= 1'b1;
      end else if (u_trig.due && trig_takes_new) begin
        waiting_r <= 1'b0;
        trig_map_r <= cfg.trig.map;
        trig_prescale_r <= cfg.trig.prescale;
        trig_latency_r <= cfg.run.latency;
      end
    end
  end
`else
  // Model the configuration that each evaluated frame must use
  assign candidate = unit_rel_frame_r - FRAME_W'(EVAL_OFFSET);
  assign since_commit = candidate - model_frame_r;
  assign takes_new = waiting_r && !since_commit[FRAME_W-1];
  assign expected_threshold = takes_new ? new_threshold_r : threshold_r;
  assign expected_window = takes_new ? new_window_r : window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
      threshold_r <= THRESHOLD_RESET;
      window_r <= WINDOW_RESET;
    end else begin
      if (pending && !pending_r) begin
        waiting_r <= 1'b1;
        model_frame_r <= commit_frame;
        new_threshold_r <= cfg.cluster.seed_threshold;
        new_window_r <= cfg.cluster.hit_window;
      end else if (unit_rel_valid_r && takes_new) begin
        waiting_r <= 1'b0;
        threshold_r <= new_threshold_r;
        window_r <= new_window_r;
      end
    end
  end
`endif

  // Induction invariants, each proved with the properties below
  // Frame distances are taken as signed 16-bit differences, which stay far from wrapping. The
  // access kinds are compared by value, because the formal front end takes no enum member through
  // a hierarchical path.
  localparam logic [3:0] KIND_SHADOW = 4'd5;
  localparam logic [3:0] KIND_TABLE = 4'd6;

  frame_t next_lag;
  logic   shadow_write_kind;
  logic   commit_write_kind;

  assign next_lag = next_r - commit_frame;
`ifdef TCT_COMMIT_TRIG
  assign trig_lag = u_trig.rel_last_r - u_trig.ptr_r;
  assign trig_since_commit = u_trig.ptr_r - commit_frame;
  assign trig_behind = trig_lag - FRAME_W'(WORD_READY_FRAMES - 1);
  assign trig_gap = u_trig.jump_next_r - u_trig.jump_last_r - 1'b1;
`endif
  assign shadow_write_kind = u_csr.write_r && (4'(u_csr.kind_r) == KIND_SHADOW
      || 4'(u_csr.kind_r) == KIND_TABLE);
  assign commit_write_kind = u_csr.write_r && u_csr.addr_r == REG_COMMIT
      && u_csr.wdata_r[u_csr.COMMIT_REQUEST];

  // Check that a registered shadow, table or commit write carries its commit guard
  a_guard_kept :
  assert property (@(posedge i_clk) !started_r || !u_csr.access_r
      || !(shadow_write_kind || commit_write_kind) || u_csr.guarded_r);

`ifndef TCT_COMMIT_TRIG
  // Check that the unit release is the release of the last cycle
  a_unit_release :
  assert property (@(posedge i_clk) !started_r || !unit_rel_valid_r
      || unit_rel_frame_r + FRAME_W'(1) == next_r);

  a_unit_phase :
  assert property (@(posedge i_clk) !started_r || !unit_rel_valid_r || phase_r);
`endif

  // Check that releases approach C one frame at a time until C is reached
  a_before_reached :
  assert property (@(posedge i_clk) !started_r || !pending || u_csr.reached_r
      || (u_csr.hold_count_r == '0 && (!pending_r || waiting_r)
      && (next_lag[FRAME_W-1] ? next_lag >= -FRAME_W'(COMMIT_LEAD) : next_lag == '0)));

  // Check that releases after C advance by one to 81 frames per counted release
  a_after_reached :
  assert property (@(posedge i_clk) !started_r || !pending || !u_csr.reached_r
      || (!next_lag[FRAME_W-1] && next_lag > FRAME_W'(u_csr.hold_count_r)
      && next_lag <= FRAME_W'(SKIP_MAX + 1) * (FRAME_W'(u_csr.hold_count_r) + FRAME_W'(1))));

  a_pending_synced :
  assert property (@(posedge i_clk) !started_r || !pending || synced_r);

`ifdef TCT_COMMIT_HIST
  // Check that the halves follow the unit release
  a_hist_halves :
  assert property (@(posedge i_clk) !started_r || ((!cl_top_r || (!phase_r && !cl_bottom_r
      && cl_frame_r + FRAME_W'(EVAL_OFFSET + 1) == next_r)) && (!cl_bottom_r || phase_r)
      && (!unit_rel_valid_r || !cl_top_r)));

  // Check that the unit switches once while the model waits, and holds the model otherwise
  a_hist_switched_flag :
  assert property (@(posedge i_clk) !started_r || (u_hist.switched_r == (pending_r
      && !hist_waiting_r) && u_hist.active_r == hist_model_r && (!hist_waiting_r
      || (pending && pending_r))));

  a_hist_waits :
  assert property (@(posedge i_clk) !started_r || !hist_waiting_r || next_lag[FRAME_W-1]
      || next_lag <= FRAME_W'(EVAL_OFFSET) || unit_rel_valid_r || cl_top_r);

  // Both settings are binned, and the switch picks the committed ones from the first frame at or
  // after C on and at no other frame
  a_hist_switch_point :
  assert property (@(posedge i_clk) !started_r || !(cl_top_r || cl_bottom_r)
      || u_hist.switch_now == hist_takes_new);

  // The unit has switched by the time the commit ends
  a_hist_switched :
  assert property (@(posedge i_clk) !started_r || !pending_r || pending || !hist_waiting_r);
`elsif TCT_COMMIT_SINGLE
  // Check that the halves follow the unit release
  a_single_halves :
  assert property (@(posedge i_clk) !started_r || ((!cl_top_r || (!phase_r && !cl_bottom_r
      && cl_frame_r + FRAME_W'(EVAL_OFFSET + 1) == next_r)) && (!cl_bottom_r || phase_r)
      && (!unit_rel_valid_r || !cl_top_r)));

  // Check that the unit switches once while the model waits
  a_single_switched_flag :
  assert property (@(posedge i_clk) !started_r || (u_single.switched_r == (pending_r
      && !single_waiting_r) && (!single_waiting_r || (pending && pending_r))));

  a_single_waits :
  assert property (@(posedge i_clk) !started_r || !single_waiting_r || next_lag[FRAME_W-1]
      || next_lag <= FRAME_W'(EVAL_OFFSET) || unit_rel_valid_r || cl_top_r);

  // The cut fields and the threshold table, which share the switch, change at the first frame at
  // or after C and at no other frame
  a_single_switch_point :
  assert property (@(posedge i_clk) !started_r || !(cl_top_r || cl_bottom_r)
      || u_single.switch_now == single_takes_new);

  // The unit has switched by the time the commit ends
  a_single_switched :
  assert property (@(posedge i_clk) !started_r || !pending_r || pending || !single_waiting_r);
`elsif TCT_COMMIT_HODO
  // Check that the unit release is the release of the last cycle, and the halves follow it
  a_hodo_release :
  assert property (@(posedge i_clk) !started_r || !unit_rel_valid_r
      || (unit_rel_frame_r + FRAME_W'(1) == next_r && phase_r && !cl_top_r));

  a_hodo_halves :
  assert property (@(posedge i_clk) !started_r || ((!cl_top_r || (!phase_r && !cl_bottom_r
      && cl_frame_r + FRAME_W'(EVAL_OFFSET + 1) == next_r)) && (!cl_bottom_r || phase_r)));

  // Check that each side switches once while its model waits, and holds the model otherwise
  a_hodo_rel_switch :
  assert property (@(posedge i_clk) !started_r || (u_hodo.rel_switched_r == (pending_r
      && !hodo_rel_waiting_r) && u_hodo.rel_active_r == hodo_rel_model_r
      && (!hodo_rel_waiting_r || (pending && pending_r))));

  a_hodo_tbl_switch :
  assert property (@(posedge i_clk) !started_r || (u_hodo.tbl_switched_r == (pending_r
      && !hodo_tbl_waiting_r) && u_hodo.match_active_r == hodo_match_model_r
      && u_hodo.range_active_r == hodo_range_model_r && (!hodo_tbl_waiting_r
      || (pending && pending_r))));

  // Check that the model sides wait only until their first frame at or after C
  a_hodo_rel_waits :
  assert property (@(posedge i_clk) !started_r || !hodo_rel_waiting_r || next_lag[FRAME_W-1]
      || next_lag == '0 || unit_rel_valid_r);

  a_hodo_tbl_waits :
  assert property (@(posedge i_clk) !started_r || !hodo_tbl_waiting_r || next_lag[FRAME_W-1]
      || next_lag <= FRAME_W'(EVAL_OFFSET) || unit_rel_valid_r || cl_top_r);

  // Every release uses one whole configuration, and every evaluated frame one whole pair of
  // tables, the new ones from frame C on
  a_hodo_rel_whole :
  assert property (@(posedge i_clk) !started_r || !unit_rel_valid_r
      || u_hodo.rel_cfg == (hodo_rel_takes_new ? cfg.hodo : hodo_rel_model_r));

  a_hodo_tbl_whole :
  assert property (@(posedge i_clk) !started_r || !u_hodo.c1_valid_r
      || (u_hodo.match_active_r == hodo_match_expected_r
      && u_hodo.range_active_r == hodo_range_expected_r));

  // Both sides have switched by the time the commit ends
  a_hodo_switched :
  assert property (@(posedge i_clk) !started_r || !pending_r || pending
      || !(hodo_rel_waiting_r || hodo_tbl_waiting_r));
`elsif TCT_COMMIT_MULT_CALIB
  // Check that the unit release is the release of the last cycle, and the halves follow it
  a_mc_release :
  assert property (@(posedge i_clk) !started_r || !unit_rel_valid_r
      || (unit_rel_frame_r + FRAME_W'(1) == next_r && phase_r && !cl_top_r));

  a_mc_halves :
  assert property (@(posedge i_clk) !started_r || ((!cl_top_r || (!phase_r && !cl_bottom_r
      && cl_frame_r + FRAME_W'(EVAL_OFFSET + 1) == next_r)) && (!cl_bottom_r || phase_r)));

  // Check that each side switches once while its model waits, and holds the model otherwise
  a_mc_rel_switch :
  assert property (@(posedge i_clk) !started_r || (u_mc.rel_switched_r == (pending_r
      && !mc_rel_waiting_r) && u_mc.rel_active_r == mc_rel_model_r && (!mc_rel_waiting_r
      || (pending && pending_r))));

  a_mc_cl_switch :
  assert property (@(posedge i_clk) !started_r || (u_mc.cl_switched_r == (pending_r
      && !mc_cl_waiting_r) && u_mc.cl_active_r == mc_cl_model_r && (!mc_cl_waiting_r
      || (pending && pending_r))));

  // Check that the model sides wait only until their first frame at or after C, which the unit
  // sees in the cycle after its release or, for the halves, in the cycle after that
  a_mc_rel_waits :
  assert property (@(posedge i_clk) !started_r || !mc_rel_waiting_r || next_lag[FRAME_W-1]
      || next_lag == '0 || unit_rel_valid_r);

  a_mc_cl_waits :
  assert property (@(posedge i_clk) !started_r || !mc_cl_waiting_r || next_lag[FRAME_W-1]
      || next_lag <= FRAME_W'(EVAL_OFFSET) || unit_rel_valid_r || cl_top_r);

  a_mc_rel_done :
  assert property (@(posedge i_clk) !started_r || mc_rel_waiting_r || !pending || !pending_r
      || !next_lag[FRAME_W-1]);

  // Every release and every evaluated frame uses one whole configuration, the new one from C on
  a_mc_rel_whole :
  assert property (@(posedge i_clk) !started_r || !unit_rel_valid_r
      || u_mc.rel_cfg == (mc_rel_takes_new ? cfg.calib : mc_rel_model_r));

  a_mc_cl_whole :
  assert property (@(posedge i_clk) !started_r || !(cl_top_r || cl_bottom_r)
      || u_mc.cl_cfg == (mc_cl_takes_new ? mc_cl_new : mc_cl_model_r));

  // Both sides have switched by the time the commit ends
  a_mc_switched :
  assert property (@(posedge i_clk) !started_r || !pending_r || pending
      || !(mc_rel_waiting_r || mc_cl_waiting_r));
`elsif TCT_COMMIT_TRIG
  // Check that releases come one frame at a time, from the sync frame on
  a_trig_started :
  assert property (@(posedge i_clk) !started_r || (u_trig.started_r
      ? (synced_r && rel_seen_r && u_trig.rel_last_r + FRAME_W'(1) == next_r)
      : (!rel_seen_r && next_r == sync_frame_r && (phase_r || u_trig.ptr_r == sync_frame_r)
      && (synced_r || (sync_frame_r == '0 && u_trig.ptr_r == '0)))));

  // Check that the pointer trails the last release by 29 frames, not counting the frames that a
  // skip passed over, or stays at the sync frame
  a_trig_pointer :
  assert property (@(posedge i_clk) !started_r || !u_trig.started_r || (u_trig.jump_pending_r
      ? trig_behind == trig_gap : (trig_lag == FRAME_W'(WORD_READY_FRAMES - 1)
      || (trig_lag < FRAME_W'(WORD_READY_FRAMES - 1) && u_trig.ptr_r == sync_frame_r))));

  // Check that a commit requested while the pointer waits at the sync frame lies at least the
  // commit lead beyond it
  a_trig_commit_lead :
  assert property (@(posedge i_clk) !started_r || !pending || (u_trig.started_r
      && trig_lag >= FRAME_W'(WORD_READY_FRAMES - 1)) || !frame_after(
      sync_frame_r + FRAME_W'(COMMIT_LEAD), commit_frame
  ));

  // Check that a skip follows the release of C, and that the frames up to C then finalize one per
  // release and end 29 releases after C
  a_trig_skip :
  assert property (@(posedge i_clk) !started_r || !u_trig.jump_pending_r || (pending
      && u_csr.reached_r && u_csr.hold_count_r != '0 && u_trig.started_r
      && u_trig.jump_last_r == commit_frame && trig_gap != '0
      && trig_gap <= FRAME_W'(SKIP_MAX) && commit_frame - u_trig.ptr_r
      + FRAME_W'(u_csr.hold_count_r) == FRAME_W'(WORD_READY_FRAMES - 1)));

  // Check that the switch is armed exactly while a pending commit has reached the pointer
  a_trig_armed :
  assert property (@(posedge i_clk) !started_r || u_trig.switch_armed_r == (pending_r
      && !u_trig.switched_r && frame_reached(
      u_trig.ptr_r, commit_frame
  )));

  // Check that the model waits while the unit has not switched, before C
  a_trig_waits :
  assert property (@(posedge i_clk) !started_r || (waiting_r == (pending && pending_r
      && !u_trig.switched_r) && (!u_trig.switched_r || (pending_r
      && frame_after(
      u_trig.ptr_r, commit_frame
  )))));

  // Check that the pointer stays within the window of the commit
  a_trig_near :
  assert property (@(posedge i_clk) !started_r || !pending_r || (trig_since_commit[FRAME_W-1]
      ? trig_since_commit >= -FRAME_W'(COMMIT_LEAD + WORD_READY_FRAMES + SKIP_MAX)
      : (trig_since_commit <= FRAME_W'(COMMIT_HOLD + SKIP_MAX) && (trig_since_commit == '0
      || u_trig.switched_r || !waiting_r))));

  // Check that releases after C advance by one frame each, and by up to 81 once
  a_trig_release_bound :
  assert property (@(posedge i_clk) !started_r || !pending || !u_csr.reached_r
      || (u_csr.hold_count_r == '0 ? next_lag == FRAME_W'(1)
      : next_lag <= FRAME_W'(u_csr.hold_count_r) + FRAME_W'(SKIP_MAX + 1)));

  // Check that the pointer advances at least one frame per release after C, so that it reaches C
  // by the 30th release after C
  a_trig_progress :
  assert property (@(posedge i_clk) !started_r || !pending || !u_csr.reached_r
      || u_trig.switched_r || !trig_since_commit[FRAME_W-1]
      || -trig_since_commit + FRAME_W'(u_csr.hold_count_r) <= FRAME_W'(WORD_READY_FRAMES - 1));

  a_trig_commit_start :
  assert property (@(posedge i_clk) !started_r || !pending || pending_r || !u_csr.reached_r);

  // Check that the unit holds the configuration of the model
  a_trig_config :
  assert property (@(posedge i_clk) !started_r || (u_trig.map_r == trig_map_r
      && u_trig.prescale_r == trig_prescale_r && u_trig.latency_r == trig_latency_r));

  // Every finalized frame uses one whole configuration, the new one with its prescaler counts
  // restarted from frame C on
  a_trig_whole :
  assert property (@(posedge i_clk) !started_r || !u_trig.due || u_trig.switch_armed_r
      == trig_takes_new);

  // The unit has switched by the time the commit ends
  a_trig_switched :
  assert property (@(posedge i_clk) !started_r || !pending_r || pending || !waiting_r);
`else
  // Check that the model waits only while its commit is pending, with the shadow values
  a_model_waits :
  assert property (@(posedge i_clk) !started_r || !waiting_r || (pending && pending_r
      && model_frame_r == commit_frame && new_threshold_r == cfg.cluster.seed_threshold
      && new_window_r == cfg.cluster.hit_window));

  // Check that the unit has not evaluated C while the model waits, and has once it stops
  a_model_not_reached :
  assert property (@(posedge i_clk) !started_r || !waiting_r || unit_rel_valid_r
      || next_lag[FRAME_W-1] || next_lag <= FRAME_W'(EVAL_OFFSET));

  a_model_switched :
  assert property (@(posedge i_clk) !started_r || !pending || !pending_r || waiting_r
      || (!next_lag[FRAME_W-1] && next_lag > FRAME_W'(EVAL_OFFSET)
      && threshold_r == cfg.cluster.seed_threshold && window_r == cfg.cluster.hit_window));

  // Check that the unit holds the configuration of the model
  a_unit_config :
  assert property (@(posedge i_clk) !started_r || (u_seed.threshold_r == threshold_r
      && u_seed.hit_window_r == window_r));

  // Every evaluated frame uses one whole configuration, the new one from frame C on
  a_whole :
  assert property (@(posedge i_clk) !started_r || !unit_rel_valid_r
      || (u_seed.threshold_sel == expected_threshold && u_seed.hit_window_sel == expected_window));
`endif

  // The commit frame is 72 frames past the oldest unreleased frame
  a_commit_frame :
  assert property (@(posedge i_clk) !started_r || !(pending && !pending_r) || commit_frame == $past(
      rel_next
  ) + FRAME_W'(COMMIT_LEAD));

endmodule

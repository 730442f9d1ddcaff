// Thame-CTP top level

module tct_top
  import tct_pkg::*;
#(
    localparam int LINK_REC_W = $bits(link_rec_t),
    localparam int STRB_W = APB_DATA_W / 8
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_sync_valid,
    input  frame_t                                   i_sync_frame,
    input  logic    [ NUM_LINKS-1:0]                 i_link_valid,
    input  logic    [ NUM_LINKS-1:0][LINK_REC_W-1:0] i_link_data,
    output logic                                     o_trig_valid,
    output logic    [ TRIG_BITS-1:0]                 o_trig_word,
    output frame_t                                   o_trig_frame,
    output logic                                     o_trig_late,
    input  logic                                     i_l1a_valid,
    input  frame_t                                   i_l1a_frame,
    output logic                                     o_busy,
    output logic                                     o_axis_tvalid,
    output record_t                                  o_axis_tdata,
    output logic                                     o_axis_tlast,
    input  logic                                     i_axis_tready,
    input  logic                                     i_psel,
    input  logic                                     i_penable,
    input  logic                                     i_pwrite,
    input  logic    [APB_ADDR_W-1:0]                 i_paddr,
    input  logic    [APB_DATA_W-1:0]                 i_pwdata,
    input  logic    [    STRB_W-1:0]                 i_pstrb,
    input  logic    [           2:0]                 i_pprot,
    output logic    [APB_DATA_W-1:0]                 o_prdata,
    output logic                                     o_pready,
    output logic                                     o_pslverr,
    output logic                                     o_irq
);

  // Reset
  logic                                      rst_sync_n;
  reset_t                                    rst_n;

  // Configuration
  cfg_t                                      cfg;
  logic                                      commit_pending;
  frame_t                                    commit_frame;
  logic                                      out_enable;
  logic                                      tbl_we;
  logic        [ TBL_INDEX_W-1:0]            tbl_addr;
  logic        [  APB_DATA_W-1:0]            tbl_wdata;
  logic        [ TBL_INDEX_W-1:0]            tbl_raddr;
  logic        [  APB_DATA_W-1:0]            tbl_rdata;
  logic                                      mon_snapshot;
  logic                                      mon_clear;
  logic        [  APB_ADDR_W-1:0]            mon_addr;
  logic        [  APB_DATA_W-1:0]            mon_rdata;

  // Time base
  logic                                      phase;
  frame_t                                    frame;
  logic                                      synced;
  frame_t                                    sync_frame;
  logic                                      sync_mismatch;
  logic                                      rel_valid;
  frame_t                                    rel_frame;
  frame_t                                    rel_next;
  frame_t                                    plan_open;
  logic                                      realign;
  logic        [     ALIGN_W-1:0]            align_delay;
  logic        [  APB_DATA_W-1:0]            timebase_mon_rdata;

  // Released frames
  logic                                      link_rel_valid;
  frame_t                                    link_rel_frame;
  energy_t     [   NUM_XTALS-1:0]            link_rel_energy;
  energy_t     [   NUM_TILES-1:0]            link_rel_tile;
  logic        [     NUM_AUX-1:0][RAW_W-1:0] link_rel_aux;
  logic        [   NUM_LINKS-1:0]            link_rel_link_err;
  logic                                      link_rel_err;
  logic        [   NUM_LINKS-1:0]            link_locked;
  logic        [  APB_DATA_W-1:0]            link_mon_rdata;

  // Seeds
  logic                                      seed_valid;
  frame_t                                    seed_frame;
  logic                                      seed_top;
  logic        [  HALF_XTALS-1:0]            seed_flags;
  seed_data_t  [  HALF_XTALS-1:0]            seed_data;
  logic                                      seed_err;

  // Clusters
  logic                                      cluster_valid;
  frame_t                                    cluster_frame;
  logic                                      cluster_top;
  logic        [MAX_CLUSTERS-1:0]            cluster_slot_valid;
  cluster_t    [MAX_CLUSTERS-1:0]            cluster;
  logic                                      cluster_overflow;
  logic                                      overflow_event;
  logic        [  APB_DATA_W-1:0]            compact_mon_rdata;

  // Positions
  logic                                      position_valid;
  frame_t                                    position_frame;
  logic                                      position_top;
  logic        [MAX_CLUSTERS-1:0]            position_slot_valid;
  cluster_t    [MAX_CLUSTERS-1:0]            position_cluster;
  position_t   [MAX_CLUSTERS-1:0]            position;
  record_t     [MAX_CLUSTERS-1:0]            position_cluster_rec;
  record_t     [MAX_CLUSTERS-1:0]            position_rec;
  record_t     [MAX_CLUSTERS-1:0]            polar_rec;
  logic        [  APB_DATA_W-1:0]            position_tbl_rdata;

  // Hodoscope flags
  logic                                      hodo_valid;
  frame_t                                    hodo_frame;
  logic                                      hodo_top;
  logic        [MAX_CLUSTERS-1:0]            hodo_slot_valid;
  cluster_t    [MAX_CLUSTERS-1:0]            hodo_cluster;
  hodo_flags_t [MAX_CLUSTERS-1:0]            hodo_flags;
  logic        [ HODO_LAYERS-1:0]            hodo_layer;
  logic        [  APB_DATA_W-1:0]            hodo_tbl_rdata;

  // Pairs
  logic                                      pair_valid;
  frame_t                                    pair_frame;
  logic        [   NUM_PAIRS-1:0]            pair_fire;
  record_t     [   NUM_PAIRS-1:0]            pair_rec;

  // Multiplicity and calibration triggers
  logic                                      mc_valid;
  frame_t                                    mc_frame;
  logic                                      mult_fire;
  record_t                                   mult_rec;
  calib_fire_t                               calib_fire;
  record_t                                   calib_rec;

  // Source scalers and histograms
  logic                                      source_valid;
  logic        [ NUM_SOURCES-1:0]            source;
  logic                                      mon_read;
  logic        [  APB_DATA_W-1:0]            hist_mon_rdata;
  logic        [  APB_DATA_W-1:0]            link_tbl_rdata;

  // Singles
  logic                                      single_valid;
  frame_t                                    single_frame;
  logic                                      single_top;
  logic        [ NUM_SINGLES-1:0]            single_fire;
  record_t     [ NUM_SINGLES-1:0]            single_rec;

  // Trigger output and readout
  logic                                      late_event;
  logic        [  APB_DATA_W-1:0]            trig_mon_rdata;
  logic                                      drop_event;
  logic                                      trunc_event;
  logic        [  APB_DATA_W-1:0]            readout_mon_rdata;

  // Ports that reset holds low
  logic                                      trig_valid;
  logic                                      busy;
  logic                                      axis_tvalid;
  logic                                      pready;
  logic                                      pslverr;
  logic                                      irq;

  tct_reset_sync u_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_sync_n)
  );

  tct_reset_tree u_reset_tree (
      .i_clk  (i_clk),
      .i_rst_n(rst_sync_n),
      .o_rst_n(rst_n)
  );

  tct_timebase u_timebase (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.timebase),
      .i_sync_valid    (i_sync_valid),
      .i_sync_frame    (i_sync_frame),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_phase         (phase),
      .o_frame         (frame),
      .o_synced        (synced),
      .o_sync_frame    (sync_frame),
      .o_sync_mismatch (sync_mismatch),
      .o_rel_valid     (rel_valid),
      .o_rel_frame     (rel_frame),
      .o_rel_next      (rel_next),
      .o_plan_open     (plan_open),
      .o_realign       (realign),
      .o_align_delay   (align_delay),
      .o_mon_rdata     (timebase_mon_rdata)
  );

  tct_link_rx u_link_rx (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.link_rx),
      .i_group_rst_n   (rst_n.link_group),
      .i_link_valid    (i_link_valid),
      .i_link_data     (i_link_data),
      .i_phase         (phase),
      .i_frame         (frame),
      .i_synced        (synced),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_rel_next      (rel_next),
      .i_plan_open     (plan_open),
      .i_realign       (realign),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .i_tbl_raddr     (tbl_raddr),
      .o_tbl_rdata     (link_tbl_rdata),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_rel_valid     (link_rel_valid),
      .o_rel_frame     (link_rel_frame),
      .o_rel_energy    (link_rel_energy),
      .o_rel_tile      (link_rel_tile),
      .o_rel_aux       (link_rel_aux),
      .o_rel_link_err  (link_rel_link_err),
      .o_rel_err       (link_rel_err),
      .o_link_locked   (link_locked),
      .o_mon_rdata     (link_mon_rdata)
  );

  tct_seed u_seed (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.seed),
      .i_history_rst_n (rst_n.seed_history),
      .i_phase         (phase),
      .i_rel_valid     (link_rel_valid),
      .i_rel_frame     (link_rel_frame),
      .i_rel_energy    (link_rel_energy),
      .i_rel_err       (link_rel_err),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (seed_valid),
      .o_frame         (seed_frame),
      .o_top           (seed_top),
      .o_seed          (seed_flags),
      .o_data          (seed_data),
      .o_err           (seed_err)
  );

  tct_compact u_compact (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.compact),
      .i_valid         (seed_valid),
      .i_frame         (seed_frame),
      .i_top           (seed_top),
      .i_seed          (seed_flags),
      .i_data          (seed_data),
      .i_err           (seed_err),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_valid         (cluster_valid),
      .o_frame         (cluster_frame),
      .o_top           (cluster_top),
      .o_cluster_valid (cluster_slot_valid),
      .o_cluster       (cluster),
      .o_overflow      (cluster_overflow),
      .o_mon_rdata     (compact_mon_rdata),
      .o_overflow_event(overflow_event)
  );

  tct_position u_position (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.position),
      .i_valid         (cluster_valid),
      .i_frame         (cluster_frame),
      .i_top           (cluster_top),
      .i_cluster_valid (cluster_slot_valid),
      .i_cluster       (cluster),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .i_tbl_raddr     (tbl_raddr),
      .o_tbl_rdata     (position_tbl_rdata),
      .o_valid         (position_valid),
      .o_frame         (position_frame),
      .o_top           (position_top),
      .o_cluster_valid (position_slot_valid),
      .o_cluster       (position_cluster),
      .o_position      (position)
  );

  // Form the cluster and position records
  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      position_cluster_rec[slot] = cluster_record(position_cluster[slot]);
      position_rec[slot] = position_xy_record(position[slot]);
      polar_rec[slot] = position_polar_record(position[slot]);
    end
  end

  tct_hodo u_hodo (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.hodo),
      .i_rel_valid     (link_rel_valid),
      .i_rel_frame     (link_rel_frame),
      .i_rel_tile      (link_rel_tile),
      .i_valid         (cluster_valid),
      .i_frame         (cluster_frame),
      .i_top           (cluster_top),
      .i_cluster_valid (cluster_slot_valid),
      .i_cluster       (cluster),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .i_tbl_raddr     (tbl_raddr),
      .o_tbl_rdata     (hodo_tbl_rdata),
      .o_valid         (hodo_valid),
      .o_frame         (hodo_frame),
      .o_top           (hodo_top),
      .o_cluster_valid (hodo_slot_valid),
      .o_cluster       (hodo_cluster),
      .o_flags         (hodo_flags),
      .o_layer         (hodo_layer)
  );

  tct_single u_single (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.single),
      .i_valid         (hodo_valid),
      .i_frame         (hodo_frame),
      .i_top           (hodo_top),
      .i_cluster_valid (hodo_slot_valid),
      .i_cluster       (hodo_cluster),
      .i_hodo          (hodo_flags),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (single_valid),
      .o_frame         (single_frame),
      .o_top           (single_top),
      .o_fire          (single_fire),
      .o_record        (single_rec)
  );

  tct_pair u_pair (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.pair),
      .i_valid         (position_valid),
      .i_frame         (position_frame),
      .i_top           (position_top),
      .i_cluster_valid (position_slot_valid),
      .i_cluster       (position_cluster),
      .i_position      (position),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (pair_valid),
      .o_frame         (pair_frame),
      .o_fire          (pair_fire),
      .o_record        (pair_rec)
  );

  tct_mult_calib u_mult_calib (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.mult_calib),
      .i_rel_valid     (link_rel_valid),
      .i_rel_frame     (link_rel_frame),
      .i_rel_aux       (link_rel_aux),
      .i_rel_err       (link_rel_err),
      .i_valid         (hodo_valid),
      .i_frame         (hodo_frame),
      .i_top           (hodo_top),
      .i_cluster_valid (hodo_slot_valid),
      .i_cluster       (hodo_cluster),
      .i_layer         (hodo_layer),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (mc_valid),
      .o_frame         (mc_frame),
      .o_mult_fire     (mult_fire),
      .o_mult_rec      (mult_rec),
      .o_calib_fire    (calib_fire),
      .o_calib_rec     (calib_rec)
  );

  tct_hist u_hist (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.hist),
      .i_bank_rst_n    (rst_n.hist_bank),
      .i_valid         (cluster_valid),
      .i_frame         (cluster_frame),
      .i_cluster_valid (cluster_slot_valid),
      .i_cluster       (cluster),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_mon_clear     (mon_clear),
      .i_mon_read      (mon_read),
      .i_mon_addr      (mon_addr),
      .o_mon_rdata     (hist_mon_rdata)
  );

  tct_trig_out u_trig_out (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.trig_out),
      .i_phase         (phase),
      .i_frame         (frame),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_sync_frame    (sync_frame),
      .i_synced        (synced),
      .i_align_delay   (align_delay),
      .i_single_valid  (single_valid),
      .i_single_frame  (single_frame),
      .i_single_top    (single_top),
      .i_single_fire   (single_fire),
      .i_pair_valid    (pair_valid),
      .i_pair_frame    (pair_frame),
      .i_pair_fire     (pair_fire),
      .i_mc_valid      (mc_valid),
      .i_mc_frame      (mc_frame),
      .i_mult_fire     (mult_fire),
      .i_calib_fire    (calib_fire),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_out_enable    (out_enable),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_trig_valid    (trig_valid),
      .o_trig_word     (o_trig_word),
      .o_trig_frame    (o_trig_frame),
      .o_trig_late     (o_trig_late),
      .o_late_event    (late_event),
      .o_source_valid  (source_valid),
      .o_source        (source),
      .o_mon_rdata     (trig_mon_rdata)
  );

  tct_readout u_readout (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n.readout),
      .i_phase            (phase),
      .i_frame            (frame),
      .i_rel_valid        (rel_valid),
      .i_rel_frame        (rel_frame),
      .i_synced           (synced),
      .i_cluster_valid    (position_valid),
      .i_cluster_frame    (position_frame),
      .i_cluster_top      (position_top),
      .i_cluster_rec_valid(position_slot_valid),
      .i_cluster_rec      (position_cluster_rec),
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
      .i_l1a_valid        (i_l1a_valid),
      .i_l1a_frame        (i_l1a_frame),
      .i_axis_tready      (i_axis_tready),
      .i_cfg              (cfg),
      .i_commit_pending   (commit_pending),
      .i_commit_frame     (commit_frame),
      .i_mon_snapshot     (mon_snapshot),
      .i_mon_clear        (mon_clear),
      .i_mon_read         (mon_read),
      .i_mon_addr         (mon_addr),
      .o_busy             (busy),
      .o_axis_tvalid      (axis_tvalid),
      .o_axis_tdata       (o_axis_tdata),
      .o_axis_tlast       (o_axis_tlast),
      .o_drop_event       (drop_event),
      .o_trunc_event      (trunc_event),
      .o_mon_rdata        (readout_mon_rdata)
  );

  // Merge the counter reads, which are 0 outside each unit's own addresses
  assign mon_rdata = timebase_mon_rdata | link_mon_rdata | compact_mon_rdata | trig_mon_rdata
      | readout_mon_rdata | hist_mon_rdata;

  // Merge the table reads in the same way
  assign tbl_rdata = link_tbl_rdata | position_tbl_rdata | hodo_tbl_rdata;

  tct_csr u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n.csr),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .i_frame         (frame),
      .i_phase         (phase),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_rel_next      (rel_next),
      .i_synced        (synced),
      .i_sync_frame    (sync_frame),
      .i_sync_mismatch (sync_mismatch),
      .i_link_locked   (link_locked),
      .i_tbl_rdata     (tbl_rdata),
      .i_mon_rdata     (mon_rdata),
      .i_evt_align_err (link_rel_valid && link_rel_err),
      .i_evt_overflow  (overflow_event),
      .i_evt_late      (late_event),
      .i_evt_l1a_drop  (drop_event),
      .i_evt_trunc     (trunc_event),
      .i_src_valid     (source_valid),
      .i_src           (source),
      .o_cfg           (cfg),
      .o_commit_pending(commit_pending),
      .o_commit_frame  (commit_frame),
      .o_out_enable    (out_enable),
      .o_tbl_we        (tbl_we),
      .o_tbl_addr      (tbl_addr),
      .o_tbl_wdata     (tbl_wdata),
      .o_tbl_raddr     (tbl_raddr),
      .o_mon_snapshot  (mon_snapshot),
      .o_mon_clear     (mon_clear),
      .o_mon_addr      (mon_addr),
      .o_mon_read      (mon_read)
  );

  // Hold the control outputs low in every cycle in reset. The gate is a register of the tree, so
  // the ports follow the pin through registers only and drop in the first cycle in reset.
  assign o_trig_valid = trig_valid && rst_n.ports;
  assign o_busy = busy && rst_n.ports;
  assign o_axis_tvalid = axis_tvalid && rst_n.ports;
  assign o_pready = pready && rst_n.ports;
  assign o_pslverr = pslverr && rst_n.ports;
  assign o_irq = irq && rst_n.ports;

  // Outputs that no unit reads
  logic unused_outputs;
  assign unused_outputs = ^{link_rel_link_err, cluster_overflow};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !rst_n.ports
  ));

  // Every unit leaves and enters reset exactly RESET_PIN_DELAY cycles after the pin
  a_reset_pin_low :
  assert property (disable iff (1'b0) !i_rst_n |-> ##RESET_PIN_DELAY rst_n == '0);

  a_reset_pin_high :
  assert property (disable iff (1'b0) i_rst_n |-> ##RESET_PIN_DELAY rst_n == '1);

  // Control outputs are low in every cycle in reset
  a_reset_outputs :
  assert property (disable iff (1'b0) !i_rst_n |-> ##RESET_PIN_DELAY !o_trig_valid && !o_busy
      && !o_axis_tvalid && !o_pready && !o_pslverr && !o_irq);

  // Stream handshake
  a_axis_valid_hold :
  assert property (o_axis_tvalid && !i_axis_tready |=> o_axis_tvalid);

  a_axis_data_hold :
  assert property (o_axis_tvalid && !i_axis_tready |=> $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tlast
  ));

  // Output words known when valid
  a_trig_known :
  assert property (o_trig_valid |-> !$isunknown({o_trig_word, o_trig_frame, o_trig_late}));

  a_axis_known :
  assert property (o_axis_tvalid |-> !$isunknown({o_axis_tdata, o_axis_tlast}));

  a_control_known :
  assert property (!$isunknown({o_trig_valid, o_axis_tvalid, o_busy, o_irq, o_pready}));

  // Valid clusters from slot 0 upwards
  a_cluster_slots_packed :
  assert property (cluster_valid |-> (cluster_slot_valid & (cluster_slot_valid + 1'b1)) == '0);
`endif

endmodule

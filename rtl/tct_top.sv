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

  localparam int TBL_ADDR_W = 11;

  // Configuration
  cfg_t                                     cfg;
  logic                                     commit_pending;
  frame_t                                   commit_frame;
  logic                                     out_enable;
  logic                                     tbl_we;
  logic       [  TBL_ADDR_W-1:0]            tbl_addr;
  logic       [  APB_DATA_W-1:0]            tbl_wdata;
  logic       [  TBL_ADDR_W-1:0]            tbl_raddr;
  logic       [  APB_DATA_W-1:0]            tbl_rdata;
  logic                                     mon_snapshot;
  logic                                     mon_clear;
  logic       [  APB_ADDR_W-1:0]            mon_addr;
  logic       [  APB_DATA_W-1:0]            mon_rdata;

  // Time base
  logic                                     phase;
  frame_t                                   frame;
  logic                                     synced;
  frame_t                                   sync_frame;
  logic                                     sync_mismatch;
  logic                                     rel_valid;
  frame_t                                   rel_frame;
  frame_t                                   rel_next;
  logic       [     ALIGN_W-1:0]            align_delay;
  logic       [  APB_DATA_W-1:0]            timebase_mon_rdata;

  // Released frames
  logic                                     link_rel_valid;
  frame_t                                   link_rel_frame;
  energy_t    [   NUM_XTALS-1:0]            link_rel_energy;
  energy_t    [   NUM_TILES-1:0]            link_rel_tile;
  logic       [     NUM_AUX-1:0][RAW_W-1:0] link_rel_aux;
  logic       [   NUM_LINKS-1:0]            link_rel_link_err;
  logic                                     link_rel_err;
  logic       [   NUM_LINKS-1:0]            link_locked;
  logic       [  APB_DATA_W-1:0]            link_mon_rdata;

  // Seeds
  logic                                     seed_valid;
  frame_t                                   seed_frame;
  logic                                     seed_top;
  logic       [  HALF_XTALS-1:0]            seed_flags;
  seed_data_t [  HALF_XTALS-1:0]            seed_data;
  logic                                     seed_err;

  // Clusters
  logic                                     cluster_valid;
  frame_t                                   cluster_frame;
  logic                                     cluster_top;
  logic       [MAX_CLUSTERS-1:0]            cluster_slot_valid;
  cluster_t   [MAX_CLUSTERS-1:0]            cluster;
  record_t    [MAX_CLUSTERS-1:0]            cluster_rec;
  logic                                     cluster_overflow;
  logic                                     overflow_event;
  logic       [  APB_DATA_W-1:0]            compact_mon_rdata;

  // Singles
  logic                                     single_valid;
  frame_t                                   single_frame;
  logic                                     single_top;
  logic       [ NUM_SINGLES-1:0]            single_fire;
  record_t    [ NUM_SINGLES-1:0]            single_rec;

  // Trigger output and readout
  logic                                     late_event;
  logic       [  APB_DATA_W-1:0]            trig_mon_rdata;
  logic                                     drop_event;
  logic                                     trunc_event;
  logic       [  APB_DATA_W-1:0]            readout_mon_rdata;

  tct_timebase u_timebase (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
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
      .o_align_delay   (align_delay),
      .o_mon_rdata     (timebase_mon_rdata)
  );

  tct_link_rx u_link_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_valid    (i_link_valid),
      .i_link_data     (i_link_data),
      .i_phase         (phase),
      .i_frame         (frame),
      .i_synced        (synced),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_rel_next      (rel_next),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .i_tbl_raddr     (tbl_raddr),
      .o_tbl_rdata     (tbl_rdata),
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
      .i_rst_n         (i_rst_n),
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
      .i_rst_n         (i_rst_n),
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

  // Form the cluster records
  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      cluster_rec[slot] = cluster_record(cluster[slot]);
    end
  end

  // The hodoscope unit is not built, so every cluster has its flags clear
  tct_single u_single (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (cluster_valid),
      .i_frame         (cluster_frame),
      .i_top           (cluster_top),
      .i_cluster_valid (cluster_slot_valid),
      .i_cluster       (cluster),
      .i_hodo          ('0),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (single_valid),
      .o_frame         (single_frame),
      .o_top           (single_top),
      .o_fire          (single_fire),
      .o_record        (single_rec)
  );

  tct_trig_out u_trig_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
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
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_out_enable    (out_enable),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_trig_valid    (o_trig_valid),
      .o_trig_word     (o_trig_word),
      .o_trig_frame    (o_trig_frame),
      .o_trig_late     (o_trig_late),
      .o_late_event    (late_event),
      .o_mon_rdata     (trig_mon_rdata)
  );

  tct_readout u_readout (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_phase            (phase),
      .i_frame            (frame),
      .i_rel_valid        (rel_valid),
      .i_rel_frame        (rel_frame),
      .i_synced           (synced),
      .i_cluster_valid    (cluster_valid),
      .i_cluster_frame    (cluster_frame),
      .i_cluster_top      (cluster_top),
      .i_cluster_rec_valid(cluster_slot_valid),
      .i_cluster_rec      (cluster_rec),
      .i_single_valid     (single_valid),
      .i_single_frame     (single_frame),
      .i_single_top       (single_top),
      .i_single_fire      (single_fire),
      .i_single_rec       (single_rec),
      .i_l1a_valid        (i_l1a_valid),
      .i_l1a_frame        (i_l1a_frame),
      .i_axis_tready      (i_axis_tready),
      .i_cfg              (cfg),
      .i_commit_pending   (commit_pending),
      .i_commit_frame     (commit_frame),
      .i_mon_snapshot     (mon_snapshot),
      .i_mon_clear        (mon_clear),
      .i_mon_addr         (mon_addr),
      .o_busy             (o_busy),
      .o_axis_tvalid      (o_axis_tvalid),
      .o_axis_tdata       (o_axis_tdata),
      .o_axis_tlast       (o_axis_tlast),
      .o_drop_event       (drop_event),
      .o_trunc_event      (trunc_event),
      .o_mon_rdata        (readout_mon_rdata)
  );

  // Merge the counter reads, which are 0 outside each unit's own addresses
  assign mon_rdata = timebase_mon_rdata | link_mon_rdata | compact_mon_rdata | trig_mon_rdata
      | readout_mon_rdata;

  tct_csr u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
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
      .o_mon_addr      (mon_addr)
  );

  // Outputs that only units of a later release read
  logic unused_outputs;
  assign unused_outputs = ^{link_rel_tile, link_rel_aux, link_rel_link_err, cluster_overflow};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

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

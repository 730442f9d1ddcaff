// Readout input stage

module tct_readout_input
  import tct_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Timebase
    input  logic   i_phase,
    input  frame_t i_frame,
    input  logic   i_rel_valid,
    input  frame_t i_rel_frame,
    input  logic   i_synced,
    output logic   o_phase,
    output frame_t o_frame,
    output logic   o_rel_valid,
    output frame_t o_rel_frame,
    output logic   o_synced,

    // Cluster and position records
    input  logic                       i_cluster_valid,
    input  frame_t                     i_cluster_frame,
    input  logic                       i_cluster_top,
    input  logic    [MAX_CLUSTERS-1:0] i_cluster_rec_valid,
    input  record_t [MAX_CLUSTERS-1:0] i_cluster_rec,
    input  record_t [MAX_CLUSTERS-1:0] i_position_rec,
    input  record_t [MAX_CLUSTERS-1:0] i_polar_rec,
    output logic                       o_cluster_valid,
    output frame_t                     o_cluster_frame,
    output logic                       o_cluster_top,
    output logic    [MAX_CLUSTERS-1:0] o_cluster_rec_valid,
    output record_t [MAX_CLUSTERS-1:0] o_cluster_rec,
    output record_t [MAX_CLUSTERS-1:0] o_position_rec,
    output record_t [MAX_CLUSTERS-1:0] o_polar_rec,

    // Singles records
    input  logic                      i_single_valid,
    input  frame_t                    i_single_frame,
    input  logic                      i_single_top,
    input  logic    [NUM_SINGLES-1:0] i_single_fire,
    input  record_t [NUM_SINGLES-1:0] i_single_rec,
    output logic                      o_single_valid,
    output frame_t                    o_single_frame,
    output logic                      o_single_top,
    output logic    [NUM_SINGLES-1:0] o_single_fire,
    output record_t [NUM_SINGLES-1:0] o_single_rec,

    // Pair records
    input  logic                    i_pair_valid,
    input  frame_t                  i_pair_frame,
    input  logic    [NUM_PAIRS-1:0] i_pair_fire,
    input  record_t [NUM_PAIRS-1:0] i_pair_rec,
    output logic                    o_pair_valid,
    output frame_t                  o_pair_frame,
    output logic    [NUM_PAIRS-1:0] o_pair_fire,
    output record_t [NUM_PAIRS-1:0] o_pair_rec,

    // Multiplicity and calibration records
    input  logic        i_mc_valid,
    input  frame_t      i_mc_frame,
    input  logic        i_mult_fire,
    input  record_t     i_mult_rec,
    input  calib_fire_t i_calib_fire,
    input  record_t     i_calib_rec,
    output logic        o_mc_valid,
    output frame_t      o_mc_frame,
    output logic        o_mult_fire,
    output record_t     o_mult_rec,
    output calib_fire_t o_calib_fire,
    output record_t     o_calib_rec,

    // L1 accepts and stream ready
    input  logic   i_l1a_valid,
    input  frame_t i_l1a_frame,
    input  logic   i_axis_tready,
    output logic   o_l1a_valid,
    output frame_t o_l1a_frame,
    output logic   o_axis_tready,

    // Configuration
    input  cfg_readout_t i_cfg_readout,
    input  cfg_run_t     i_cfg_run,
    input  logic         i_commit_pending,
    input  frame_t       i_commit_frame,
    output cfg_readout_t o_cfg_readout,
    output cfg_run_t     o_cfg_run,
    output logic         o_commit_pending,
    output frame_t       o_commit_frame,

    // Monitoring
    input  logic                  i_mon_snapshot,
    input  logic                  i_mon_clear,
    input  logic                  i_mon_read,
    input  logic [APB_ADDR_W-1:0] i_mon_addr,
    output logic                  o_mon_snapshot,
    output logic                  o_mon_clear,
    output logic                  o_mon_read,
    output logic [APB_ADDR_W-1:0] o_mon_addr
);

  logic                            running_r;

  logic                            phase_r;
  frame_t                          frame_r;
  logic                            rel_valid_r;
  frame_t                          rel_frame_r;
  logic                            synced_r;

  logic                            cluster_valid_r;
  frame_t                          cluster_frame_r;
  logic                            cluster_top_r;
  logic         [MAX_CLUSTERS-1:0] cluster_rec_valid_r;
  record_t      [MAX_CLUSTERS-1:0] cluster_rec_r;
  record_t      [MAX_CLUSTERS-1:0] position_rec_r;
  record_t      [MAX_CLUSTERS-1:0] polar_rec_r;

  logic                            single_valid_r;
  frame_t                          single_frame_r;
  logic                            single_top_r;
  logic         [ NUM_SINGLES-1:0] single_fire_r;
  record_t      [ NUM_SINGLES-1:0] single_rec_r;

  logic                            pair_valid_r;
  frame_t                          pair_frame_r;
  logic         [   NUM_PAIRS-1:0] pair_fire_r;
  record_t      [   NUM_PAIRS-1:0] pair_rec_r;

  logic                            mc_valid_r;
  frame_t                          mc_frame_r;
  logic                            mult_fire_r;
  record_t                         mult_rec_r;
  calib_fire_t                     calib_fire_r;
  record_t                         calib_rec_r;

  logic                            l1a_valid_r;
  frame_t                          l1a_frame_r;
  logic                            axis_tready_r;

  cfg_readout_t                    cfg_readout_r;
  cfg_run_t                        cfg_run_r;
  logic                            commit_pending_r;
  frame_t                          commit_frame_r;

  logic                            mon_snapshot_r;
  logic                            mon_clear_r;
  logic                            mon_read_r;
  logic         [  APB_ADDR_W-1:0] mon_addr_r;

  // Register every pin with no reset and no gate in front, so that a pin drives flop D pins only.
  // The reset is registered with them and masks the strobes taken in the last cycle in reset.
  always_ff @(posedge i_clk) begin
    running_r <= i_rst_n;

    phase_r <= i_phase;
    frame_r <= i_frame;
    rel_valid_r <= i_rel_valid;
    rel_frame_r <= i_rel_frame;
    synced_r <= i_synced;

    cluster_valid_r <= i_cluster_valid;
    cluster_frame_r <= i_cluster_frame;
    cluster_top_r <= i_cluster_top;
    cluster_rec_valid_r <= i_cluster_rec_valid;
    cluster_rec_r <= i_cluster_rec;
    position_rec_r <= i_position_rec;
    polar_rec_r <= i_polar_rec;

    single_valid_r <= i_single_valid;
    single_frame_r <= i_single_frame;
    single_top_r <= i_single_top;
    single_fire_r <= i_single_fire;
    single_rec_r <= i_single_rec;

    pair_valid_r <= i_pair_valid;
    pair_frame_r <= i_pair_frame;
    pair_fire_r <= i_pair_fire;
    pair_rec_r <= i_pair_rec;

    mc_valid_r <= i_mc_valid;
    mc_frame_r <= i_mc_frame;
    mult_fire_r <= i_mult_fire;
    mult_rec_r <= i_mult_rec;
    calib_fire_r <= i_calib_fire;
    calib_rec_r <= i_calib_rec;

    l1a_valid_r <= i_l1a_valid;
    l1a_frame_r <= i_l1a_frame;
    axis_tready_r <= i_axis_tready;

    cfg_readout_r <= i_cfg_readout;
    cfg_run_r <= i_cfg_run;
    commit_pending_r <= i_commit_pending;
    commit_frame_r <= i_commit_frame;

    mon_snapshot_r <= i_mon_snapshot;
    mon_clear_r <= i_mon_clear;
    mon_read_r <= i_mon_read;
    mon_addr_r <= i_mon_addr;
  end

  // Pass the registered values on, strobes masked
  assign o_phase = phase_r;
  assign o_frame = frame_r;
  assign o_rel_valid = rel_valid_r && running_r;
  assign o_rel_frame = rel_frame_r;
  assign o_synced = synced_r && running_r;

  assign o_cluster_valid = cluster_valid_r && running_r;
  assign o_cluster_frame = cluster_frame_r;
  assign o_cluster_top = cluster_top_r;
  assign o_cluster_rec_valid = cluster_rec_valid_r;
  assign o_cluster_rec = cluster_rec_r;
  assign o_position_rec = position_rec_r;
  assign o_polar_rec = polar_rec_r;

  assign o_single_valid = single_valid_r && running_r;
  assign o_single_frame = single_frame_r;
  assign o_single_top = single_top_r;
  assign o_single_fire = single_fire_r;
  assign o_single_rec = single_rec_r;

  assign o_pair_valid = pair_valid_r && running_r;
  assign o_pair_frame = pair_frame_r;
  assign o_pair_fire = pair_fire_r;
  assign o_pair_rec = pair_rec_r;

  assign o_mc_valid = mc_valid_r && running_r;
  assign o_mc_frame = mc_frame_r;
  assign o_mult_fire = mult_fire_r;
  assign o_mult_rec = mult_rec_r;
  assign o_calib_fire = calib_fire_r;
  assign o_calib_rec = calib_rec_r;

  assign o_l1a_valid = l1a_valid_r && running_r;
  assign o_l1a_frame = l1a_frame_r;
  assign o_axis_tready = axis_tready_r;

  assign o_cfg_readout = cfg_readout_r;
  assign o_cfg_run = cfg_run_r;
  assign o_commit_pending = commit_pending_r && running_r;
  assign o_commit_frame = commit_frame_r;

  assign o_mon_snapshot = mon_snapshot_r && running_r;
  assign o_mon_clear = mon_clear_r && running_r;
  assign o_mon_read = mon_read_r && running_r;
  assign o_mon_addr = mon_addr_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Strobes follow their pins one cycle late
  a_accept_late :
  assert property (running_r |-> o_l1a_valid == $past(i_l1a_valid));

  a_release_late :
  assert property (running_r |-> o_rel_valid == $past(i_rel_valid));

  // Nothing taken in reset reaches the unit
  a_masked_after_reset :
  assert property (!running_r |-> !o_l1a_valid && !o_rel_valid && !o_commit_pending);
`endif

endmodule

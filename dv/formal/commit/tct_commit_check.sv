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
  assign rel_frame = next_r + (skip_allowed_r ? FRAME_W'(i_skip) : '0);
  assign rel_next  = rel_valid ? rel_frame : next_r;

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

  // Model the configuration that each evaluated frame must use
  assign candidate = unit_rel_frame_r - FRAME_W'(EVAL_OFFSET);
  assign since_commit = candidate - model_frame_r;
  assign takes_new = waiting_r && !since_commit[FRAME_W-1];
  assign expected_threshold = takes_new ? new_threshold_r : threshold_r;
  assign expected_window = takes_new ? new_window_r : window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      waiting_r <= 1'b0;
      threshold_r <= THRESHOLD_RESET;
      window_r <= WINDOW_RESET;
    end else begin
      pending_r <= pending;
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
  assign shadow_write_kind = u_csr.write_r && (4'(u_csr.kind_r) == KIND_SHADOW
      || 4'(u_csr.kind_r) == KIND_TABLE);
  assign commit_write_kind = u_csr.write_r && u_csr.addr_r == REG_COMMIT
      && u_csr.wdata_r[u_csr.COMMIT_REQUEST];

  // Check that a registered shadow, table or commit write carries its commit guard
  a_guard_kept :
  assert property (@(posedge i_clk) !started_r || !u_csr.access_r
      || !(shadow_write_kind || commit_write_kind) || u_csr.guarded_r);

  // Check that the unit release is the release of the last cycle
  a_unit_release :
  assert property (@(posedge i_clk) !started_r || !unit_rel_valid_r
      || unit_rel_frame_r + FRAME_W'(1) == next_r);

  a_unit_phase :
  assert property (@(posedge i_clk) !started_r || !unit_rel_valid_r || phase_r);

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

  // The commit frame is 72 frames past the oldest unreleased frame
  a_commit_frame :
  assert property (@(posedge i_clk) !started_r || !(pending && !pending_r) || commit_frame == $past(
      rel_next
  ) + FRAME_W'(COMMIT_LEAD));

endmodule

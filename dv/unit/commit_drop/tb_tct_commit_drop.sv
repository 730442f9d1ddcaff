// Commit across a lowered alignment delay

module tb_tct_commit_drop;

  import tct_pkg::*;

  localparam frame_t SYNC_FRAME = 100;
  localparam int NEW_THRESHOLD = 150;
  localparam int NEW_WINDOW = 1;
  localparam int NEW_LATENCY = 60;
  localparam int NEW_PRESCALE = 5;
  localparam int RUN_LIMIT = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int passed = 0;
  int failed = 0;

  // APB and sync
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic sync_valid = 1'b0;

  // Time base and register block
  cfg_t cfg;
  logic pending;
  frame_t commit_frame;
  logic out_enable;
  logic tbl_we;
  logic [10:0] tbl_addr;
  logic [10:0] tbl_raddr;
  logic [APB_DATA_W-1:0] tbl_wdata;
  logic mon_snapshot;
  logic mon_clear;
  logic [APB_ADDR_W-1:0] mon_addr;
  logic phase;
  logic synced;
  logic sync_mismatch;
  logic rel_valid;
  frame_t frame;
  frame_t sync_frame;
  frame_t rel_frame;
  frame_t rel_next;
  logic [ALIGN_W-1:0] align_delay;
  logic [APB_DATA_W-1:0] timebase_mon;

  // Units under the commit
  logic lag_valid = 1'b0;
  frame_t lag_frame = '0;
  logic seed_valid;
  logic seed_top;
  logic seed_err;
  frame_t seed_frame;
  logic [HALF_XTALS-1:0] seed_map;
  seed_data_t [HALF_XTALS-1:0] seed_data;
  logic trig_valid;
  logic trig_late;
  logic late_event;
  logic [TRIG_BITS-1:0] trig_word;
  logic [APB_DATA_W-1:0] trig_mon;
  frame_t trig_frame;

  always #1 clk = ~clk;

  tct_timebase u_timebase (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_sync_valid    (sync_valid),
      .i_sync_frame    (SYNC_FRAME),
      .i_cfg           (cfg),
      .i_commit_pending(pending),
      .i_commit_frame  (commit_frame),
      .i_mon_snapshot  (1'b0),
      .i_mon_clear     (1'b0),
      .i_mon_addr      ('0),
      .o_phase         (phase),
      .o_frame         (frame),
      .o_synced        (synced),
      .o_sync_frame    (sync_frame),
      .o_sync_mismatch (sync_mismatch),
      .o_rel_valid     (rel_valid),
      .o_rel_frame     (rel_frame),
      .o_rel_next      (rel_next),
      .o_align_delay   (align_delay),
      .o_mon_rdata     (timebase_mon)
  );

  tct_csr u_csr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (4'hF),
      .i_pprot         (3'b000),
      .o_prdata        (prdata),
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

  // Delay releases by one cycle, as the link receiver does
  always_ff @(posedge clk) begin
    lag_valid <= rst_n && rel_valid;
    lag_frame <= rel_frame;
  end

  tct_seed u_seed (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_history_rst_n (rst_n),
      .i_phase         (!phase),
      .i_rel_valid     (lag_valid),
      .i_rel_frame     (lag_frame),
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

  tct_trig_out u_trig_out (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_phase         (phase),
      .i_frame         (frame),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_sync_frame    (sync_frame),
      .i_synced        (synced),
      .i_align_delay   (align_delay),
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
      .i_out_enable    (1'b0),
      .i_mon_snapshot  (1'b0),
      .i_mon_clear     (1'b0),
      .i_mon_addr      ('0),
      .o_trig_valid    (trig_valid),
      .o_trig_word     (trig_word),
      .o_trig_frame    (trig_frame),
      .o_trig_late     (trig_late),
      .o_late_event    (late_event),
      .o_source_valid  (),
      .o_source        (),
      .o_mon_rdata     (trig_mon)
  );

  task automatic check(input bit condition, input string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", text);
    end
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, $sformatf("write of %04h completes without error", address));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Stop a run that never ends the commit
  initial begin
    repeat (RUN_LIMIT) @(posedge clk);
    $display("FAIL watchdog: the commit did not end within %0d cycles", RUN_LIMIT);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "commit drop test failed");
  end

  // The active copies are checked inside the units, because no port of these units shows them
  initial begin
    $display("commit drop: reset, sync at frame %0d", SYNC_FRAME);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Sync in a phase 0 cycle of the free-running counter
    @(negedge clk);
    if (phase) @(negedge clk);
    sync_valid = 1'b1;
    @(negedge clk);
    sync_valid = 1'b0;

    // Lower the delay from 48 to 8 together with other fields, then commit
    apb_write(REG_SEED_THRESHOLD, NEW_THRESHOLD);
    apb_write(REG_HIT_WINDOW, NEW_WINDOW);
    apb_write(REG_ALIGN_DELAY, ALIGN_DELAY_MIN);
    apb_write(REG_PRESCALE_BASE, NEW_PRESCALE);
    apb_write(REG_LATENCY, NEW_LATENCY);
    apb_write(REG_COMMIT, 1);
    $display("commit drop: commit frame %0d, pending %0d", commit_frame, pending);
    check(pending, "commit is pending");

    // Wait for the end of the commit and let the last switches settle
    wait (!pending);
    repeat (4) @(posedge clk);
    $display("commit drop: commit ended at counter frame %0d", frame);

    check(align_delay == ALIGN_W'(ALIGN_DELAY_MIN), $sformatf(
          "time base delay %0d, expected %0d", align_delay, ALIGN_DELAY_MIN));
    check(u_seed.threshold_r == E_W'(NEW_THRESHOLD), $sformatf(
          "seed threshold %0d, expected %0d", u_seed.threshold_r, NEW_THRESHOLD));
    check(u_seed.hit_window_r == K_W'(NEW_WINDOW), $sformatf(
          "seed hit window %0d, expected %0d", u_seed.hit_window_r, NEW_WINDOW));
    check(u_trig_out.latency_r == LATENCY_W'(NEW_LATENCY), $sformatf(
          "trigger latency %0d, expected %0d", u_trig_out.latency_r, NEW_LATENCY));
    check(u_trig_out.prescale_r[0] == PRESCALE_W'(NEW_PRESCALE), $sformatf(
          "prescale of bit 0 %0d, expected %0d", u_trig_out.prescale_r[0], NEW_PRESCALE));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "commit drop test failed");
    $finish;
  end

endmodule

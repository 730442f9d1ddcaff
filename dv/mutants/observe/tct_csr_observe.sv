// Register block as the units read it

module tct_csr_observe
  import tct_pkg::*;
#(
    localparam int STRB_W = APB_DATA_W / 8
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic   [ APB_ADDR_W-1:0] i_paddr,
    input  logic   [ APB_DATA_W-1:0] i_pwdata,
    input  logic   [     STRB_W-1:0] i_pstrb,
    input  logic   [            2:0] i_pprot,
    output logic   [ APB_DATA_W-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,
    output logic                     o_irq,
    input  frame_t                   i_frame,
    input  logic                     i_phase,
    input  logic                     i_rel_valid,
    input  frame_t                   i_rel_frame,
    input  frame_t                   i_rel_next,
    input  logic                     i_synced,
    input  frame_t                   i_sync_frame,
    input  logic                     i_sync_mismatch,
    input  logic   [  NUM_LINKS-1:0] i_link_locked,
    input  logic   [ APB_DATA_W-1:0] i_tbl_rdata,
    input  logic   [ APB_DATA_W-1:0] i_mon_rdata,
    input  logic                     i_evt_align_err,
    input  logic                     i_evt_overflow,
    input  logic                     i_evt_late,
    input  logic                     i_evt_l1a_drop,
    input  logic                     i_evt_trunc,
    input  logic                     i_src_valid,
    input  logic   [NUM_SOURCES-1:0] i_src,
    output cfg_t                     o_cfg,
    output logic                     o_commit_pending,
    output frame_t                   o_commit_frame,
    output logic                     o_out_enable,
    output logic                     o_tbl_we,
    output logic   [TBL_INDEX_W-1:0] o_tbl_addr,
    output logic   [ APB_DATA_W-1:0] o_tbl_wdata,
    output logic   [TBL_INDEX_W-1:0] o_tbl_raddr,
    output logic                     o_mon_snapshot,
    output logic                     o_mon_clear,
    output logic   [ APB_ADDR_W-1:0] o_mon_addr,
    output logic                     o_mon_read
);

  logic [APB_DATA_W-1:0] tbl_wdata;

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
      .i_frame         (i_frame),
      .i_phase         (i_phase),
      .i_rel_valid     (i_rel_valid),
      .i_rel_frame     (i_rel_frame),
      .i_rel_next      (i_rel_next),
      .i_synced        (i_synced),
      .i_sync_frame    (i_sync_frame),
      .i_sync_mismatch (i_sync_mismatch),
      .i_link_locked   (i_link_locked),
      .i_tbl_rdata     (i_tbl_rdata),
      .i_mon_rdata     (i_mon_rdata),
      .i_evt_align_err (i_evt_align_err),
      .i_evt_overflow  (i_evt_overflow),
      .i_evt_late      (i_evt_late),
      .i_evt_l1a_drop  (i_evt_l1a_drop),
      .i_evt_trunc     (i_evt_trunc),
      .i_src_valid     (i_src_valid),
      .i_src           (i_src),
      .o_cfg           (o_cfg),
      .o_commit_pending(o_commit_pending),
      .o_commit_frame  (o_commit_frame),
      .o_out_enable    (o_out_enable),
      .o_tbl_we        (o_tbl_we),
      .o_tbl_addr      (o_tbl_addr),
      .o_tbl_wdata     (tbl_wdata),
      .o_tbl_raddr     (o_tbl_raddr),
      .o_mon_snapshot  (o_mon_snapshot),
      .o_mon_clear     (o_mon_clear),
      .o_mon_addr      (o_mon_addr),
      .o_mon_read      (o_mon_read)
  );

  // Pass the table write data with its enable. Every unit takes the data only in a cycle with
  // the enable, so the data between writes is never seen.
  assign o_tbl_wdata = o_tbl_we ? tbl_wdata : '0;

endmodule

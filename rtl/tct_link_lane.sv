// Link lane

module tct_link_lane
  import tct_pkg::*;
#(
    parameter bit HODO = 1'b0,
    parameter int SLOT_COUNT = 16
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_link_valid,
    input  logic    [           31:0]            i_link_data,
    input  logic                                 i_synced,
    input  frame_t                               i_arrival_open,
    input  frame_t                               i_open_frame,
    input  logic                                 i_rel_valid,
    input  frame_t                               i_rel_frame,
    input  logic    [ SLOT_COUNT-1:0]            i_clear_slots,
    input  logic    [    NSAMP_W-1:0]            i_nsamples,
    input  logic                                 i_commit_pending,
    input  frame_t                               i_commit_frame,
    input  logic                                 i_tbl_we,
    input  logic    [       CH_W-1:0]            i_tbl_index,
    input  logic    [ APB_DATA_W-1:0]            i_tbl_wdata,
    input  logic    [       CH_W-1:0]            i_tbl_rindex,
    output logic    [ APB_DATA_W-1:0]            o_tbl_rdata,
    input  logic                                 i_mon_snapshot,
    input  logic                                 i_mon_clear,
    input  logic    [            2:0]            i_mon_select,
    output logic    [  COUNTER_W-1:0]            o_mon_rdata,
    output logic                                 o_locked,
    output energy_t [CH_PER_LINK-1:0]            o_rel_energy,
    output logic                                 o_rel_err,
    output logic                                 o_release_err,
    output logic    [    NUM_AUX-1:0][RAW_W-1:0] o_release_aux
);

  typedef struct packed {
    frame_t            frame;
    logic [KIND_W-1:0] kind;
    logic              bad;
    logic              last;
    logic [CH_W-1:0]   channel;
    logic [RAW_W-1:0]  value;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);
  localparam int COUNT_W = $clog2(LINK_BUF_DEPTH + 1);

  entry_t                         push_entry;
  logic                           push_valid;
  logic                           push_ready;
  entry_t                         head_entry;
  logic                           head_valid;
  logic                           pop;
  logic                           overflow_mark;
  logic   [NUM_LINK_COUNTERS-1:0] arrival_events;
  logic   [NUM_LINK_COUNTERS-1:0] reader_events;
  // The occupancy is only checked in assertions
  // verilator lint_off UNUSEDSIGNAL
  logic   [          COUNT_W-1:0] buffer_count;
  // verilator lint_on UNUSEDSIGNAL

  // Check arrivals
  tct_link_checker #(
      .HODO(HODO)
  ) u_checker (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_valid   (i_link_valid),
      .i_link_data    (i_link_data),
      .i_synced       (i_synced),
      .i_open_frame   (i_arrival_open),
      .i_rel_valid    (i_rel_valid),
      .i_rel_frame    (i_rel_frame),
      .i_push_ready   (push_ready),
      .o_push_valid   (push_valid),
      .o_push_frame   (push_entry.frame),
      .o_push_kind    (push_entry.kind),
      .o_push_bad     (push_entry.bad),
      .o_push_last    (push_entry.last),
      .o_push_channel (push_entry.channel),
      .o_push_value   (push_entry.value),
      .o_locked       (o_locked),
      .o_overflow_mark(overflow_mark),
      .o_events       (arrival_events)
  );

  // Buffer the records
  tct_fifo #(
      .DEPTH(LINK_BUF_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_entry),
      .o_pop_valid (head_valid),
      .i_pop_ready (pop),
      .o_pop_data  (head_entry),
      .o_count     (buffer_count)
  );

  // Read, calibrate and stage
  tct_link_reader #(
      .HODO      (HODO),
      .SLOT_COUNT(SLOT_COUNT)
  ) u_reader (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_head_valid    (head_valid),
      .i_head_frame    (head_entry.frame),
      .i_head_kind     (head_entry.kind),
      .i_head_bad      (head_entry.bad),
      .i_head_last     (head_entry.last),
      .i_head_channel  (head_entry.channel),
      .i_head_value    (head_entry.value),
      .o_pop           (pop),
      .i_open_frame    (i_open_frame),
      .i_rel_valid     (i_rel_valid),
      .i_rel_frame     (i_rel_frame),
      .i_clear_slots   (i_clear_slots),
      .i_overflow_mark (overflow_mark),
      .i_nsamples      (i_nsamples),
      .i_commit_pending(i_commit_pending),
      .i_commit_frame  (i_commit_frame),
      .i_tbl_we        (i_tbl_we),
      .i_tbl_index     (i_tbl_index),
      .i_tbl_wdata     (i_tbl_wdata),
      .i_tbl_rindex    (i_tbl_rindex),
      .o_tbl_rdata     (o_tbl_rdata),
      .o_rel_energy    (o_rel_energy),
      .o_rel_err       (o_rel_err),
      .o_release_err   (o_release_err),
      .o_release_aux   (o_release_aux),
      .o_events        (reader_events)
  );

  // Count errors
  tct_link_counters u_counters (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_arrival_events(arrival_events),
      .i_reader_events (reader_events),
      .i_snapshot      (i_mon_snapshot),
      .i_clear         (i_mon_clear),
      .i_select        (i_mon_select),
      .o_rdata         (o_mon_rdata)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // The buffer is never pushed when full
  a_buffer_not_full :
  assert property (push_valid |-> buffer_count < COUNT_W'(LINK_BUF_DEPTH));

  // Every push is a record that the checker accepted
  a_push_accepted :
  assert property (push_valid |-> push_ready);

  a_pop_known :
  assert property (!$isunknown({pop, head_valid}));
`endif

endmodule

// Readout stream output stage

module tct_readout_output
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stream from the reader
    input  logic    i_valid,
    output logic    o_ready,
    input  record_t i_data,
    input  logic    i_last,

    // Stream at the pins
    output logic    o_axis_tvalid,
    output record_t o_axis_tdata,
    output logic    o_axis_tlast,
    input  logic    i_axis_tready,

    // Valid and last at the pins one cycle late
    output logic o_sent_valid,
    output logic o_sent_last,
    output logic o_sent_lost
);

  logic    main_valid_r;
  logic    main_last_r;
  record_t main_data_r;
  logic    skid_valid_r;
  logic    skid_last_r;
  record_t skid_data_r;
  logic    main_load;
  logic    push;
  logic    sent_valid_r;
  logic    sent_last_r;
  logic    sent_lost_r;

  // Take a word while the skid register is empty. The ready pin selects the loads here and nowhere
  // else, because a ready taken through a register cannot keep a full-rate handshake with the valid
  // and data pins driven from registers.
  assign o_ready = !skid_valid_r;
  assign push = i_valid && !skid_valid_r;
  assign main_load = i_axis_tready || !main_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r <= 1'b0;
      main_last_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (main_load) begin
      main_valid_r <= skid_valid_r || push;
      main_last_r  <= skid_valid_r ? skid_last_r : push && i_last;
      skid_valid_r <= 1'b0;
    end else if (push) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (main_load) begin
      main_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (push && !main_load) begin
      skid_data_r <= i_data;
      skid_last_r <= i_last;
    end
  end

  assign o_axis_tvalid = main_valid_r;
  assign o_axis_tdata  = main_data_r;
  assign o_axis_tlast  = main_last_r;

  // Keep a copy of the pins for the busy rule, which sees the handshake with the registered ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r <= 1'b0;
      sent_last_r  <= 1'b0;
      sent_lost_r  <= 1'b0;
    end else begin
      sent_valid_r <= main_valid_r;
      sent_last_r  <= main_last_r;
      sent_lost_r  <= main_data_r[TRAILER_LOST_BIT];
    end
  end

  assign o_sent_valid = sent_valid_r;
  assign o_sent_last  = sent_last_r;
  assign o_sent_lost  = sent_lost_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Words are neither lost nor repeated
  a_stream_stable :
  assert property (o_axis_tvalid && !i_axis_tready |=> o_axis_tvalid && $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tlast
  ));

  a_no_overrun :
  assert property (skid_valid_r |-> main_valid_r);

  a_last_with_valid :
  assert property (o_axis_tlast |-> o_axis_tvalid);
`endif

endmodule

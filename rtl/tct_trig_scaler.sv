// Monitor scaler with snapshot

module tct_trig_scaler
  import tct_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_event,
    input  logic                 i_snapshot,
    input  logic                 i_clear,
    output logic [COUNTER_W-1:0] o_value
);

  logic [COUNTER_W-1:0] live_r;
  logic [COUNTER_W-1:0] live_base;

  // Count this cycle's event after a clear
  assign live_base = i_clear ? '0 : live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_base + COUNTER_W'(i_event);
    end
  end

  // Snapshot the value before this cycle's clear and event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_value <= '0;
    end else if (i_snapshot) begin
      o_value <= live_r;
    end
  end

endmodule

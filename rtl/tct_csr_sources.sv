// Trigger source scalers

module tct_csr_sources
  import tct_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic [NUM_SOURCES-1:0] i_sources,
    input  logic                   i_snapshot,
    input  logic                   i_clear,
    input  logic [ APB_ADDR_W-1:0] i_addr,
    output logic                   o_hit,
    output logic [  COUNTER_W-1:0] o_data
);

  localparam int WORD_SHIFT = 2;
  localparam int SLOT_W = $clog2(NUM_SOURCES);
  localparam int SLOTS = 1 << SLOT_W;
  localparam int BLOCK_SHIFT = SLOT_W + WORD_SHIFT;

  logic [ SLOTS-1:0][COUNTER_W-1:0] value;
  logic [SLOT_W-1:0]                slot;

  // One scaler per source, counting frames before the prescaler
  for (genvar source = 0; source < SLOTS; source++) begin : g_source
    if (source < NUM_SOURCES) begin : g_scaler
      tct_trig_scaler u_scaler (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_event   (i_valid && i_sources[source]),
          .i_snapshot(i_snapshot),
          .i_clear   (i_clear),
          .o_value   (value[source])
      );
    end else begin : g_spare
      assign value[source] = '0;
    end
  end

  // Decode the snapshot read
  assign slot = i_addr[WORD_SHIFT+:SLOT_W];
  assign o_hit = i_addr[APB_ADDR_W-1:BLOCK_SHIFT] == MON_SOURCE_BASE[APB_ADDR_W-1:BLOCK_SHIFT]
      && i_addr[WORD_SHIFT-1:0] == '0 && {1'b0, slot} < (SLOT_W + 1)'(NUM_SOURCES);
  assign o_data = o_hit ? value[slot] : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_valid_known :
  assert property (!$isunknown(i_valid));

  a_sources_known :
  assert property (i_valid |-> !$isunknown(i_sources));

  a_block_aligned :
  assert property (MON_SOURCE_BASE[BLOCK_SHIFT-1:0] == '0);
`endif

endmodule

// Link error counters

module tct_link_counters
  import tct_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic [NUM_LINK_COUNTERS-1:0] i_arrival_events,
    input  logic [NUM_LINK_COUNTERS-1:0] i_reader_events,
    input  logic                         i_snapshot,
    input  logic                         i_clear,
    input  logic [                  2:0] i_select,
    output logic [        COUNTER_W-1:0] o_rdata
);

  logic [NUM_LINK_COUNTERS-1:0][COUNTER_W-1:0] count_r;
  logic [NUM_LINK_COUNTERS-1:0][COUNTER_W-1:0] count_nxt;
  logic [NUM_LINK_COUNTERS-1:0][COUNTER_W-1:0] snap_r;

  // Add both sources after a clear of the same cycle
  always_comb begin
    for (int index = 0; index < NUM_LINK_COUNTERS; index++) begin
      count_nxt[index] = (i_clear ? '0 : count_r[index]) + COUNTER_W'(i_arrival_events[index])
          + COUNTER_W'(i_reader_events[index]);
    end
  end

  // Update live and snapshot copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      snap_r  <= '0;
    end else begin
      count_r <= count_nxt;
      if (i_snapshot) begin
        snap_r <= count_r;
      end
    end
  end

  // Read the snapshot
  assign o_rdata = (32'(i_select) < NUM_LINK_COUNTERS) ? snap_r[i_select] : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Each counter takes at most one event from each source
  for (genvar index = 0; index < NUM_LINK_COUNTERS; index++) begin : g_check
    a_counter_step :
    assert property (!i_clear |=> count_r[index] - $past(count_r[index]) <= COUNTER_W'(2));
  end

  a_arrival_onehot :
  assert property ($onehot0(i_arrival_events));

  a_pulses_known :
  assert property (!$isunknown({i_arrival_events, i_reader_events, i_snapshot, i_clear}));
`endif

endmodule

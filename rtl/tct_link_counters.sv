// Link error counters

module tct_link_counters
  import tct_pkg::*;
#(
    localparam int PTR_W = $clog2(LINK_BUF_DEPTH) + 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic [NUM_LINK_COUNTERS-1:0] i_sequence_events,
    input  logic [NUM_LINK_COUNTERS-1:0] i_check_events,
    input  logic                         i_missing,
    input  logic                         i_incomplete,
    input  logic [            PTR_W-1:0] i_flushed,
    input  logic                         i_snapshot,
    input  logic                         i_clear,
    input  logic [                  2:0] i_select,
    output logic [        COUNTER_W-1:0] o_rdata
);

  logic [NUM_LINK_COUNTERS-1:0][COUNTER_W-1:0] count_r;
  logic [NUM_LINK_COUNTERS-1:0][COUNTER_W-1:0] count_nxt;
  logic [NUM_LINK_COUNTERS-1:0][COUNTER_W-1:0] snap_r;
  logic [NUM_LINK_COUNTERS-1:0]                release_events;
  logic [NUM_LINK_COUNTERS-1:0][    PTR_W-1:0] step;
  logic [NUM_LINK_COUNTERS-1:0][    PTR_W-1:0] step_r;

  always_comb begin
    release_events = '0;
    release_events[LCNT_MISSING] = i_missing;
    release_events[LCNT_INCOMPLETE] = i_incomplete;
  end

  // Sum the sources of each counter a cycle ahead of the count
  always_comb begin
    for (int index = 0; index < NUM_LINK_COUNTERS; index++) begin
      step[index] = PTR_W'(i_sequence_events[index]) + PTR_W'(i_check_events[index])
          + PTR_W'(release_events[index]);
      if (index == int'(LCNT_FLUSHED)) begin
        step[index] = step[index] + i_flushed;
      end
    end
  end

  // Add the step, or restart from it on a clear. The clear selects after the adder, because
  // it reaches every counter of every link.
  always_comb begin
    for (int index = 0; index < NUM_LINK_COUNTERS; index++) begin
      count_nxt[index] = i_clear ? COUNTER_W'(step_r[index])
          : count_r[index] + COUNTER_W'(step_r[index]);
    end
  end

  // Update live and snapshot copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r  <= '0;
      count_r <= '0;
      snap_r  <= '0;
    end else begin
      step_r  <= step;
      count_r <= count_nxt;
      if (i_snapshot) begin
        snap_r <= count_r;
      end
    end
  end

  // Read the snapshot
  assign o_rdata = snap_r[i_select];

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Each counter takes at most one event from each source
  for (genvar index = 0; index < NUM_LINK_COUNTERS; index++) begin : g_check
    if (index != int'(LCNT_FLUSHED)) begin : g_events
      a_counter_step :
      assert property (!i_clear |=> count_r[index] - $past(count_r[index]) <= COUNTER_W'(3));
    end
  end

  a_sequence_onehot :
  assert property ($onehot0(i_sequence_events));

  a_check_onehot :
  assert property ($onehot0(i_check_events));

  a_release_apart :
  assert property (!(i_missing && i_incomplete));

  a_pulses_known :
  assert property (!$isunknown(
      {i_sequence_events, i_check_events, i_missing, i_incomplete, i_flushed, i_snapshot, i_clear}
  ));
`endif

endmodule

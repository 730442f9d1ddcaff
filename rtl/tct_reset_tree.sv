// Reset distribution

module tct_reset_tree
  import tct_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    output reset_t o_rst_n
);

  // Units, one register each at the first level
  localparam int UNIT_TIMEBASE = 0;
  localparam int UNIT_LINK_RX = 1;
  localparam int UNIT_SEED = 2;
  localparam int UNIT_COMPACT = 3;
  localparam int UNIT_POSITION = 4;
  localparam int UNIT_HODO = 5;
  localparam int UNIT_SINGLE = 6;
  localparam int UNIT_PAIR = 7;
  localparam int UNIT_MULT_CALIB = 8;
  localparam int UNIT_HIST = 9;
  localparam int UNIT_TRIG_OUT = 10;
  localparam int UNIT_READOUT = 11;
  localparam int UNIT_CSR = 12;
  localparam int UNIT_PORTS = 13;
  localparam int UNITS = 14;
  localparam int LEAVES = $bits(reset_t);

  logic   [UNITS-1:0] unit_rst_n;
  reset_t             leaf_nxt;

  // Load the first level from the synchronizer. Every register is kept, because synthesis would
  // otherwise join equal registers and undo the tree. Simulation starts every register in reset,
  // so that no unit runs from unknown state before the pin reaches it.
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
`ifdef SYNTHESIS
    (* keep = "true" *) logic rst_n_r;
`else
    logic rst_n_r = 1'b0;
`endif

    always_ff @(posedge i_clk) begin
      rst_n_r <= i_rst_n;
    end

    assign unit_rst_n[unit] = rst_n_r;
  end

  // Feed each leaf from the register of its unit
  always_comb begin
    leaf_nxt.timebase     = unit_rst_n[UNIT_TIMEBASE];
    leaf_nxt.link_rx      = unit_rst_n[UNIT_LINK_RX];
    leaf_nxt.link_group   = {RESET_LINK_GROUPS{unit_rst_n[UNIT_LINK_RX]}};
    leaf_nxt.seed         = unit_rst_n[UNIT_SEED];
    leaf_nxt.seed_history = unit_rst_n[UNIT_SEED];
    leaf_nxt.compact      = unit_rst_n[UNIT_COMPACT];
    leaf_nxt.position     = unit_rst_n[UNIT_POSITION];
    leaf_nxt.hodo         = unit_rst_n[UNIT_HODO];
    leaf_nxt.single       = unit_rst_n[UNIT_SINGLE];
    leaf_nxt.pair         = unit_rst_n[UNIT_PAIR];
    leaf_nxt.mult_calib   = unit_rst_n[UNIT_MULT_CALIB];
    leaf_nxt.hist         = unit_rst_n[UNIT_HIST];
    leaf_nxt.hist_bank    = {RESET_HIST_BANKS{unit_rst_n[UNIT_HIST]}};
    leaf_nxt.trig_out     = unit_rst_n[UNIT_TRIG_OUT];
    leaf_nxt.readout      = unit_rst_n[UNIT_READOUT];
    leaf_nxt.csr          = unit_rst_n[UNIT_CSR];
    leaf_nxt.ports        = unit_rst_n[UNIT_PORTS];
  end

  // Register every leaf on its own
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
`ifdef SYNTHESIS
    (* keep = "true" *) logic rst_n_r;
`else
    logic rst_n_r = 1'b0;
`endif

    always_ff @(posedge i_clk) begin
      rst_n_r <= leaf_nxt[leaf];
    end

    assign o_rst_n[leaf] = rst_n_r;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Every leaf follows the input exactly RESET_TREE_STAGES cycles late
  a_tree_delay :
  assert property (!$isunknown(
      i_rst_n
  ) |-> ##RESET_TREE_STAGES o_rst_n == {LEAVES{$past(
      i_rst_n, RESET_TREE_STAGES
  )}});

  initial begin
    a_tree_stages : assert (RESET_TREE_STAGES == 2);
  end
`endif

endmodule

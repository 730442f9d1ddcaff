// Cluster rate and energy histograms

module tct_hist
  import tct_pkg::*;
#(
    // Narrower counters let a unit test reach the wrap
    parameter int COUNT_W = COUNTER_W
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic     [RESET_HIST_BANKS-1:0] i_bank_rst_n,
    input  logic                            i_valid,
    input  frame_t                          i_frame,
    input  logic     [    MAX_CLUSTERS-1:0] i_cluster_valid,
    // Only the seed position and the energy of a cluster are binned
    /* verilator lint_off UNUSEDSIGNAL */
    input  cluster_t [    MAX_CLUSTERS-1:0] i_cluster,
    // Every unit takes the whole configuration and reads only its own fields
    input  cfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_commit_pending,
    input  frame_t                          i_commit_frame,
    input  logic                            i_mon_clear,
    input  logic                            i_mon_read,
    input  logic     [      APB_ADDR_W-1:0] i_mon_addr,
    output logic     [      APB_DATA_W-1:0] o_mon_rdata
);

  localparam int WORD_SHIFT = 2;
  localparam int ENERGY_INCR_W = $clog2(MAX_CLUSTERS + 1);
  localparam cfg_hist_t HIST_RESET = cfg_reset().hist;
  localparam int BANK_RATE = 0;
  localparam int BANK_ENERGY = 1;

  // Bin of a cluster energy
  function automatic logic [HIST_BIN_W-1:0] energy_bin(input sum_t energy,
                                                       input logic [HIST_SHIFT_W-1:0] shift);
    sum_t shifted;
    shifted = energy >> shift;
    return (shifted > SUM_W'(HIST_BINS - 1)) ? HIST_BIN_W'(HIST_BINS - 1) : shifted[HIST_BIN_W-1:0];
  endfunction

  // Address inside a counter block
  function automatic logic block_hit(input logic [APB_ADDR_W-1:0] addr,
                                     input logic [APB_ADDR_W-1:0] base, input int words);
    logic [APB_ADDR_W:0] offset;
    offset = {1'b0, addr} - {1'b0, base};
    return !offset[APB_ADDR_W] && offset < (APB_ADDR_W + 1)'(words << WORD_SHIFT);
  endfunction

  // Commit switch
  logic                                            switched_r;
  logic                                            switch_now;
  cfg_hist_t                                       active_r;

  // Binned clusters
  logic      [MAX_CLUSTERS-1:0]                    slot_valid_r;
  logic      [MAX_CLUSTERS-1:0][       XTAL_W-1:0] crystal_r;
  logic      [MAX_CLUSTERS-1:0]                    keep_active_r;
  logic      [MAX_CLUSTERS-1:0]                    keep_pending_r;
  logic      [MAX_CLUSTERS-1:0][   HIST_BIN_W-1:0] bin_active_r;
  logic      [MAX_CLUSTERS-1:0][   HIST_BIN_W-1:0] bin_pending_r;
  logic                                            use_pending_r;
  logic      [MAX_CLUSTERS-1:0]                    energy_take;
  logic      [MAX_CLUSTERS-1:0][   HIST_BIN_W-1:0] bin;
  logic      [MAX_CLUSTERS-1:0][       XTAL_W-1:0] crystal;
  logic      [MAX_CLUSTERS-1:0]                    keep_active;
  logic      [MAX_CLUSTERS-1:0]                    keep_pending;
  logic      [MAX_CLUSTERS-1:0][   HIST_BIN_W-1:0] bin_active;
  logic      [MAX_CLUSTERS-1:0][   HIST_BIN_W-1:0] bin_pending;

  // Increments of this cycle
  logic      [   NUM_XTALS-1:0][              0:0] rate_incr;
  logic      [   HIST_BINS-1:0][ENERGY_INCR_W-1:0] energy_incr;

  // Counter reads
  logic                                            rate_read;
  logic                                            energy_read;
  logic      [      XTAL_W-1:0]                    rate_bin;
  logic      [  HIST_BIN_W-1:0]                    energy_bin_read;
  logic                                            rate_read_valid;
  logic                                            energy_read_valid;
  logic      [     COUNT_W-1:0]                    rate_read_data;
  logic      [     COUNT_W-1:0]                    energy_read_data;

  // Switch at the first frame at or after C
  assign switch_now = i_valid && i_commit_pending && !switched_r && frame_reached(
      i_frame, i_commit_frame
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switched_r <= 1'b0;
      active_r   <= HIST_RESET;
    end else begin
      if (!i_commit_pending) begin
        switched_r <= 1'b0;
      end else begin
        switched_r <= switched_r || switch_now;
      end
      if (switch_now) begin
        active_r <= i_cfg.hist;
      end
    end
  end

  // Bin every cluster under both settings, and let the commit switch pick one a cycle later
  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      crystal[slot] = XTAL_W'(i_cluster[slot].col) * XTAL_W'(ROWS) + XTAL_W'(i_cluster[slot].row);
      keep_active[slot] = !active_r.filter_enable || crystal[slot] == active_r.filter_crystal;
      keep_pending[slot] = !i_cfg.hist.filter_enable || crystal[slot] == i_cfg.hist.filter_crystal;
      bin_active[slot] = energy_bin(i_cluster[slot].energy, active_r.energy_shift);
      bin_pending[slot] = energy_bin(i_cluster[slot].energy, i_cfg.hist.energy_shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r  <= '0;
      use_pending_r <= 1'b0;
    end else begin
      use_pending_r <= switch_now;
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        slot_valid_r[slot] <= i_valid && i_cluster_valid[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      crystal_r[slot] <= crystal[slot];
      keep_active_r[slot] <= keep_active[slot];
      keep_pending_r[slot] <= keep_pending[slot];
      bin_active_r[slot] <= bin_active[slot];
      bin_pending_r[slot] <= bin_pending[slot];
    end
  end

  // Decode the increments. The clusters of one half and frame are distinct seeds, so a crystal
  // takes at most one of them, while an energy bin can take all four.
  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      energy_take[slot] = slot_valid_r[slot]
          && (use_pending_r ? keep_pending_r[slot] : keep_active_r[slot]);
      bin[slot] = use_pending_r ? bin_pending_r[slot] : bin_active_r[slot];
    end
  end

  always_comb begin
    rate_incr   = '0;
    energy_incr = '0;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      for (int xtal = 0; xtal < NUM_XTALS; xtal++) begin
        if (slot_valid_r[slot] && crystal_r[slot] == XTAL_W'(xtal)) begin
          rate_incr[xtal] = 1'b1;
        end
      end
      for (int index = 0; index < HIST_BINS; index++) begin
        if (energy_take[slot] && bin[slot] == HIST_BIN_W'(index)) begin
          energy_incr[index] = energy_incr[index] + 1'b1;
        end
      end
    end
  end

  // Decode the counter reads
  assign rate_bin = i_mon_addr[WORD_SHIFT+:XTAL_W] - MON_HIST_RATE_BASE[WORD_SHIFT+:XTAL_W];
  assign energy_bin_read = i_mon_addr[WORD_SHIFT+:HIST_BIN_W]
      - MON_HIST_ENERGY_BASE[WORD_SHIFT+:HIST_BIN_W];
  assign rate_read = i_mon_read && block_hit(
      i_mon_addr, MON_HIST_RATE_BASE, NUM_XTALS
  ) && i_mon_addr[WORD_SHIFT-1:0] == '0;
  assign energy_read = i_mon_read && block_hit(
      i_mon_addr, MON_HIST_ENERGY_BASE, HIST_BINS
  ) && i_mon_addr[WORD_SHIFT-1:0] == '0;

  // A crystal lies in one half, and the halves take turns, so it seeds at most every other cycle
  tct_hist_bank #(
      .BINS    (NUM_XTALS),
      .INCR_W  (1),
      .MAX_INCR(1),
      .INCR_GAP(2),
      .COUNT_W (COUNT_W)
  ) u_rate (
      .i_clk       (i_clk),
      .i_rst_n     (i_bank_rst_n[BANK_RATE]),
      .i_incr      (rate_incr),
      .i_clear     (i_mon_clear),
      .i_read      (rate_read),
      .i_read_bin  (rate_bin),
      .o_read_valid(rate_read_valid),
      .o_read_data (rate_read_data)
  );

  tct_hist_bank #(
      .BINS    (HIST_BINS),
      .INCR_W  (ENERGY_INCR_W),
      .MAX_INCR(MAX_CLUSTERS),
      .INCR_GAP(1),
      .COUNT_W (COUNT_W)
  ) u_energy (
      .i_clk       (i_clk),
      .i_rst_n     (i_bank_rst_n[BANK_ENERGY]),
      .i_incr      (energy_incr),
      .i_clear     (i_mon_clear),
      .i_read      (energy_read),
      .i_read_bin  (energy_bin_read),
      .o_read_valid(energy_read_valid),
      .o_read_data (energy_read_data)
  );

  // Each bank drives 0 outside the cycle of its result
  assign o_mon_rdata = APB_DATA_W'(rate_read_data) | APB_DATA_W'(energy_read_data);

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Both banks are in reset with the unit
  a_bank_reset :
  assert property (disable iff (1'b0) i_bank_rst_n == {RESET_HIST_BANKS{i_rst_n}});

  // A counter is read in one APB word
  if (COUNT_W > APB_DATA_W) begin : g_count_width
    $error("tct_hist: COUNT_W %0d exceeds the APB data width", COUNT_W);
  end

  // One crystal takes at most one cluster a cycle
  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_distinct
    for (genvar other = slot + 1; other < MAX_CLUSTERS; other++) begin : g_other
      a_distinct_crystals :
      assert property (slot_valid_r[slot] && slot_valid_r[other] |->
          crystal_r[slot] != crystal_r[other]);
    end
  end

  // A crystal seeded in one cycle is not seeded in the next
  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_gap
    for (genvar other = 0; other < MAX_CLUSTERS; other++) begin : g_other
      a_crystal_gap :
      assert property (slot_valid_r[slot] && $past(
          slot_valid_r[other]
      ) |-> crystal_r[slot] != $past(
          crystal_r[other]
      ));
    end
  end

  a_one_result :
  assert property (!(rate_read_valid && energy_read_valid));

  a_inputs_known :
  assert property (!$isunknown({i_valid, i_mon_read, i_mon_clear}));

  a_clusters_known :
  assert property (i_valid |-> !$isunknown(i_cluster_valid));
`endif

endmodule

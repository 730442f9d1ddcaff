// Pair instance decisions

module tct_pair_judge
  import tct_pkg::*;
#(
    parameter int INSTANCE = 0,
    parameter int ENTRIES  = (K_MAX + 1) * MAX_CLUSTERS
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    // Stage 3, pair arithmetic and cluster cuts
    input  logic                                                      i_valid,
    input  logic                                                      i_top,
    input  frame_t                                                    i_frame,
    // The energy and distance parameters are used before this point
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_pair_t                                                 i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [MAX_CLUSTERS-1:0][ENTRIES-1:0]                 i_pair_valid,
    input  logic      [MAX_CLUSTERS-1:0][ENTRIES-1:0][PAIR_SUM_W-1:0] i_sum,
    input  sum_t      [MAX_CLUSTERS-1:0][ENTRIES-1:0]                 i_diff,
    input  logic      [MAX_CLUSTERS-1:0][ENTRIES-1:0][   ANGLE_W-1:0] i_angle_diff,
    input  logic      [MAX_CLUSTERS-1:0]                              i_new_energy,
    input  logic      [     ENTRIES-1:0]                              i_entry_energy,
    // Stage 4, entry energy-distance bits
    input  logic      [MAX_CLUSTERS-1:0][ENTRIES-1:0]                 i_low_new,
    input  logic      [MAX_CLUSTERS-1:0][ENTRIES-1:0]                 i_pair_align,
    input  logic      [     ENTRIES-1:0]                              i_entry_edist,
    // Stage 5, energy-distance bits of the new clusters
    input  logic      [MAX_CLUSTERS-1:0]                              i_new_edist,
    output logic                                                      o_fire,
    output record_t                                                   o_record
);

  localparam int SLOT_W = $clog2(MAX_CLUSTERS);
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int DT_W = 3;
  localparam int INSTANCE_W = 3;

  typedef struct packed {
    pair_cuts_t         cuts;
    logic               low_new;
    logic [ENTRY_W-1:0] entry;
    logic               align_err;
  } candidate_t;

  typedef struct packed {
    logic              fire;
    pair_cuts_t        cuts;
    logic [DT_W-1:0]   dt;
    logic [SLOT_W-1:0] top_slot;
    logic [SLOT_W-1:0] bottom_slot;
    logic              align_err;
  } result_t;

  // First set bit of an entry vector
  function automatic logic [ENTRY_W-1:0] first_entry(input logic [ENTRIES-1:0] bits);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int k = ENTRIES - 1; k >= 0; k--) begin
      if (bits[k]) begin
        index = ENTRY_W'(k);
      end
    end
    return index;
  endfunction

  logic                                       s3_valid_r;
  logic                                       s3_top_r;
  frame_t                                     s3_frame_r;
  logic                                       s3_enable_r;
  logic                                       s3_edist_enable_r;
  pair_cuts_t [MAX_CLUSTERS-1:0][ENTRIES-1:0] s3_cuts_r;
  logic       [MAX_CLUSTERS-1:0][ENTRIES-1:0] s3_base_r;

  logic                                       s4_valid_r;
  logic                                       s4_top_r;
  frame_t                                     s4_frame_r;
  logic                                       s4_enable_r;
  logic                                       s4_edist_enable_r;
  logic       [MAX_CLUSTERS-1:0]              s4_any_r          [2];
  candidate_t [MAX_CLUSTERS-1:0]              s4_candidate_r    [2];

  result_t                                    half;
  result_t                                    top_hold_r;
  result_t                                    chosen;

  // Stage 3, cuts of every pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [DT_W-1:0] window;
    window = (i_cfg.window > K_W'(K_MAX)) ? DT_W'(K_MAX) : DT_W'(i_cfg.window);
    s3_top_r          <= i_top;
    s3_frame_r        <= i_frame;
    s3_enable_r       <= i_cfg.enable;
    s3_edist_enable_r <= i_cfg.edist_enable;
    for (int j = 0; j < MAX_CLUSTERS; j++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        pair_cuts_t cuts;
        logic       in_window;
        cuts.energy = i_new_energy[j] && i_entry_energy[k];
        cuts.sum = (i_sum[j][k] >= i_cfg.sum_min) && (i_sum[j][k] <= i_cfg.sum_max);
        cuts.diff = i_diff[j][k] <= i_cfg.diff_max;
        cuts.edist = 1'b0;
        cuts.coplanar = i_angle_diff[j][k] <= i_cfg.coplanar_max;
        in_window = (k >> SLOT_W) <= int'(window);
        s3_cuts_r[j][k] <= cuts;
        s3_base_r[j][k] <= i_pair_valid[j][k] && in_window && cuts.energy
            && (cuts.sum || !i_cfg.sum_enable) && (cuts.diff || !i_cfg.diff_enable)
            && (cuts.coplanar || !i_cfg.coplanar_enable);
      end
    end
  end

  // Stage 4, first passing entry per new cluster for either bit of the new cluster
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [ENTRIES-1:0] entry_pass;
    entry_pass = i_entry_edist | {ENTRIES{!s3_edist_enable_r}};
    s4_top_r          <= s3_top_r;
    s4_frame_r        <= s3_frame_r;
    s4_enable_r       <= s3_enable_r;
    s4_edist_enable_r <= s3_edist_enable_r;
    for (int j = 0; j < MAX_CLUSTERS; j++) begin
      for (int set = 0; set < 2; set++) begin
        logic       [ENTRIES-1:0] passing;
        logic       [ENTRY_W-1:0] entry;
        candidate_t               candidate;
        // Set 0 assumes the new cluster fails energy-distance, set 1 that it passes
        if (set == 0) begin
          passing = s3_base_r[j] & ~i_low_new[j] & entry_pass;
        end else begin
          passing = s3_base_r[j] & (i_low_new[j] | entry_pass);
        end
        entry = first_entry(passing);

        // Select the entry by compare, because ENTRIES need not be a power of two
        candidate = '0;
        for (int k = 0; k < ENTRIES; k++) begin
          if (entry == ENTRY_W'(k)) begin
            candidate.cuts       = s3_cuts_r[j][k];
            candidate.cuts.edist = i_entry_edist[k];
            candidate.low_new    = i_low_new[j][k];
            candidate.align_err  = i_pair_align[j][k];
          end
        end
        candidate.entry = entry;
        s4_any_r[set][j]       <= |passing;
        s4_candidate_r[set][j] <= candidate;
      end
    end
  end

  // Stage 5, settle the new clusters' bits and pick the first passing pair
  always_comb begin
    half = '0;
    for (int j = MAX_CLUSTERS - 1; j >= 0; j--) begin
      logic       edist_pass;
      candidate_t candidate;
      edist_pass = i_new_edist[j] || !s4_edist_enable_r;
      candidate  = s4_candidate_r[edist_pass][j];
      if (candidate.low_new) begin
        candidate.cuts.edist = i_new_edist[j];
      end
      if (s4_any_r[edist_pass][j]) begin
        half.fire      = 1'b1;
        half.cuts      = candidate.cuts;
        half.dt        = DT_W'(candidate.entry[ENTRY_W-1:SLOT_W]);
        half.align_err = candidate.align_err;
        if (s4_top_r) begin
          half.top_slot    = SLOT_W'(j);
          half.bottom_slot = candidate.entry[SLOT_W-1:0];
        end else begin
          half.top_slot    = candidate.entry[SLOT_W-1:0];
          half.bottom_slot = SLOT_W'(j);
        end
      end
    end
  end

  // Hold the top half until its bottom half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_hold_r <= '0;
    end else if (s4_valid_r && s4_top_r) begin
      top_hold_r <= half;
    end
  end

  assign chosen = top_hold_r.fire ? top_hold_r : half;

  // Output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fire <= 1'b0;
    end else begin
      o_fire <= s4_valid_r && !s4_top_r && s4_enable_r && chosen.fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_enable_r && chosen.fire) begin
      o_record <= pair_record(
          INSTANCE_W'(INSTANCE),
          chosen.cuts,
          chosen.dt,
          chosen.top_slot,
          chosen.bottom_slot,
          s4_frame_r,
          chosen.align_err
      );
    end else begin
      o_record <= '0;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_halves_paired :
  assert property (s4_valid_r && !s4_top_r |-> $past(
      s4_valid_r && s4_top_r
  ) && ($past(
      s4_frame_r
  ) == s4_frame_r));

  a_fire_bottom :
  assert property (o_fire |-> $past(s4_valid_r && !s4_top_r));
`endif

endmodule

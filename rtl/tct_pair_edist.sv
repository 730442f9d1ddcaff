// Pair energy-distance bits

module tct_pair_edist
  import tct_pkg::*;
(
    input  logic                                                  i_clk,
    input  sum_t [MAX_CLUSTERS-1:0]                               i_energy,
    input  logic [MAX_CLUSTERS-1:0][    SXY_W-1:0]                i_sx,
    input  logic [MAX_CLUSTERS-1:0][    SXY_W-1:0]                i_sy,
    // Index 0 holds the active parameters and index 1 the pending ones
    input  logic [   NUM_PAIRS-1:0][          1:0][EDIST_F_W-1:0] i_factor,
    input  sum_t [   NUM_PAIRS-1:0][          1:0]                i_threshold,
    input  logic                                                  i_use_pending,
    // Index 0 under the parameters of the frame, index 1 under the pending ones
    output logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][          1:0] o_pass
);

  localparam int CHUNK_W = 16;
  localparam int HIGH_W = SXY_W - CHUNK_W;
  localparam int HH_W = 2 * HIGH_W;
  localparam int HL_W = HIGH_W + CHUNK_W + 1;
  localparam int LL_W = 2 * CHUNK_W;
  localparam int SQUARE_W = 2 * SXY_W;
  localparam int SQUARE_SUM_W = SQUARE_W + 2;
  localparam int PRODUCT_W = 2 * SUM_W;
  localparam int FACTOR_SQ_W = 2 * EDIST_F_W;
  localparam int MARGIN_W = 2 * CHUNK_W;
  localparam int FACTOR_CHUNKS = FACTOR_SQ_W / CHUNK_W;
  localparam int SQUARE_CHUNKS = (SQUARE_W + CHUNK_W - 1) / CHUNK_W;
  localparam int PART_W = 2 * CHUNK_W;
  localparam int EVEN_PARTS = (SQUARE_CHUNKS + 1) / 2;
  localparam int ODD_PARTS = SQUARE_CHUNKS / 2;
  localparam int LHS_W = FACTOR_SQ_W + SQUARE_W;
  localparam int RHS_SHIFT = 2 * (EDIST_F_FRAC + GEO_FRAC);
  localparam int RHS_W = 2 * MARGIN_W + RHS_SHIFT;

  // Stage 1, squares of the sums split into 16-bit chunks, H - E and F^2
  logic [MAX_CLUSTERS-1:0][1:0][HH_W-1:0] s1_hh_r;
  logic [MAX_CLUSTERS-1:0][1:0][HL_W-1:0] s1_hl_r;
  logic [MAX_CLUSTERS-1:0][1:0][LL_W-1:0] s1_ll_r;
  // Keep one energy register per instance and one F^2 register per lane. Merged back into one,
  // each would drive every multiplier of its stage and miss the clock on fan-out alone.
  (* keep *) sum_t [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0] s1_energy_r;
  sum_t [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s1_distance_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s1_above_r;
  logic [NUM_PAIRS-1:0][1:0][FACTOR_SQ_W-1:0] s1_factor_sq_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      for (int axis = 0; axis < 2; axis++) begin
        logic signed [ SXY_W-1:0] value;
        logic signed [HIGH_W-1:0] high;
        logic signed [ CHUNK_W:0] low;
        value = (axis == 0) ? $signed(i_sx[lane]) : $signed(i_sy[lane]);
        high  = value[SXY_W-1:CHUNK_W];
        low   = $signed({1'b0, value[CHUNK_W-1:0]});
        s1_hh_r[lane][axis] <= HH_W'(high) * HH_W'(high);
        s1_hl_r[lane][axis] <= HL_W'(high) * HL_W'(low);
        s1_ll_r[lane][axis] <= LL_W'(value[CHUNK_W-1:0]) * LL_W'(value[CHUNK_W-1:0]);
      end
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        s1_energy_r[lane][inst] <= i_energy[lane];
        for (int set = 0; set < 2; set++) begin
          logic above;
          above = i_threshold[inst][set] > i_energy[lane];
          s1_distance_r[lane][inst][set] <= above ? i_threshold[inst][set] - i_energy[lane] : '0;
          s1_above_r[lane][inst][set] <= above;
        end
      end
    end
    for (int inst = 0; inst < NUM_PAIRS; inst++) begin
      for (int set = 0; set < 2; set++) begin
        s1_factor_sq_r[inst][set] <=
            FACTOR_SQ_W'(i_factor[inst][set]) * FACTOR_SQ_W'(i_factor[inst][set]);
      end
    end
  end

  // Stage 2, SX^2 + SY^2 and the margin M = E * (H - E)
  logic [MAX_CLUSTERS-1:0][SQUARE_W-1:0] s2_square_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][MARGIN_W-1:0] s2_margin_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s2_above_r;
  (* keep *) logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][FACTOR_SQ_W-1:0] s2_factor_sq_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      logic signed [SQUARE_SUM_W-1:0] total;
      total = '0;
      for (int axis = 0; axis < 2; axis++) begin
        total += SQUARE_SUM_W'($signed(s1_hh_r[lane][axis])) <<< (2 * CHUNK_W);
        total += SQUARE_SUM_W'($signed(s1_hl_r[lane][axis])) <<< (CHUNK_W + 1);
        total += $signed(SQUARE_SUM_W'(s1_ll_r[lane][axis]));
      end
      s2_square_r[lane] <= SQUARE_W'(total);
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        for (int set = 0; set < 2; set++) begin
          // The margin field holds E * (H - E), see the width check below
          s2_margin_r[lane][inst][set] <=
              MARGIN_W'(PRODUCT_W'(s1_distance_r[lane][inst][set]) * PRODUCT_W'(s1_energy_r[lane][inst]));
          s2_above_r[lane][inst][set] <= s1_above_r[lane][inst][set];
        end
      end
    end
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      s2_factor_sq_r[lane] <= s1_factor_sq_r;
    end
  end

  // Stage 3, partial products of F^2 * S and M^2
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][FACTOR_CHUNKS-1:0][SQUARE_CHUNKS-1:0][PART_W-1:0]
      s3_lhs_part_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][2:0][PART_W-1:0] s3_rhs_part_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s3_above_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      logic [SQUARE_CHUNKS*CHUNK_W-1:0] square;
      square = (SQUARE_CHUNKS * CHUNK_W)'(s2_square_r[lane]);
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        for (int set = 0; set < 2; set++) begin
          logic [MARGIN_W-1:0] margin;
          margin = s2_margin_r[lane][inst][set];
          for (int f = 0; f < FACTOR_CHUNKS; f++) begin
            for (int s = 0; s < SQUARE_CHUNKS; s++) begin
              s3_lhs_part_r[lane][inst][set][f][s] <=
                  PART_W'(s2_factor_sq_r[lane][inst][set][f*CHUNK_W+:CHUNK_W])
                  * PART_W'(square[s*CHUNK_W+:CHUNK_W]);
            end
          end
          s3_rhs_part_r[lane][inst][set][0] <=
              PART_W'(margin[CHUNK_W-1:0]) * PART_W'(margin[CHUNK_W-1:0]);
          s3_rhs_part_r[lane][inst][set][1] <=
              PART_W'(margin[CHUNK_W-1:0]) * PART_W'(margin[MARGIN_W-1:CHUNK_W]);
          s3_rhs_part_r[lane][inst][set][2] <=
              PART_W'(margin[MARGIN_W-1:CHUNK_W]) * PART_W'(margin[MARGIN_W-1:CHUNK_W]);
          s3_above_r[lane][inst][set] <= s2_above_r[lane][inst][set];
        end
      end
    end
  end

  // Pick the frame's parameters only at the end, to keep the commit switch out of
  // the multipliers
  logic s1_use_pending_r;
  logic s2_use_pending_r;
  logic s3_use_pending_r;

  always_ff @(posedge i_clk) begin
    s1_use_pending_r <= i_use_pending;
    s2_use_pending_r <= s1_use_pending_r;
    s3_use_pending_r <= s2_use_pending_r;
  end

  // Stage 4, compare F^2 * S with 2^24 * M^2
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        logic [1:0] pass;
        for (int set = 0; set < 2; set++) begin
          logic [LHS_W-1:0] lhs;
          logic [RHS_W-1:0] rhs;
          logic [FACTOR_CHUNKS-1:0][EVEN_PARTS*PART_W-1:0] even;
          logic [FACTOR_CHUNKS-1:0][ODD_PARTS*PART_W-1:0] odd;
          // Join the products of even and of odd square chunks, which do not overlap, so the
          // compare adds four terms instead of ten
          for (int f = 0; f < FACTOR_CHUNKS; f++) begin
            for (int s = 0; s < SQUARE_CHUNKS; s++) begin
              if (s % 2 == 0) begin
                even[f][(s/2)*PART_W+:PART_W] = s3_lhs_part_r[lane][inst][set][f][s];
              end else begin
                odd[f][(s/2)*PART_W+:PART_W] = s3_lhs_part_r[lane][inst][set][f][s];
              end
            end
          end
          lhs = '0;
          for (int f = 0; f < FACTOR_CHUNKS; f++) begin
            lhs += (LHS_W'(even[f]) << (CHUNK_W * f)) + (LHS_W'(odd[f]) << (CHUNK_W * (f + 1)));
          end
          rhs = (RHS_W'({s3_rhs_part_r[lane][inst][set][2], s3_rhs_part_r[lane][inst][set][0]})
                 + (RHS_W'(s3_rhs_part_r[lane][inst][set][1]) << (CHUNK_W + 1))) << RHS_SHIFT;
          pass[set] = !s3_above_r[lane][inst][set] || (lhs >= LHS_W'(rhs));
        end
        o_pass[lane][inst][0] <= s3_use_pending_r ? pass[1] : pass[0];
        o_pass[lane][inst][1] <= pass[1];
      end
    end
  end

`ifndef SYNTHESIS
  // E * (H - E) is at most H^2 / 4, so the margin field holds it whenever H > E
  localparam longint SUM_LIMIT = (64'sd1 <<< SUM_W) - 1;

  initial begin
    a_margin_width : assert (((SUM_LIMIT * SUM_LIMIT) >>> 2) < (64'sd1 <<< MARGIN_W));
  end
`endif

endmodule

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

  // Every multiplier is split into partial products of a 16-bit chunk by a byte
  localparam int CHUNK_W = 16;
  localparam int BYTE_W = 8;
  localparam int PART_W = CHUNK_W + BYTE_W;

  // Squares of the sums, |v| = u + s with u = v ^ s and u below 2^(SXY_W-1)
  localparam int MAG_W = SXY_W - 1;
  localparam int SQUARE_W = 2 * SXY_W;
  localparam int AXIS_ROWS = 10;
  localparam int SQUARE_ROWS = 2 * AXIS_ROWS;
  localparam int MAX_ROWS = SQUARE_ROWS;
  localparam int SQUARE_SPLIT = SQUARE_W / 2;
  localparam int SQUARE_CHUNKS = (SQUARE_W + CHUNK_W - 1) / CHUNK_W;

  // F^2, the margin M = E * (H - E) and M^2
  localparam int FACTOR_SQ_W = 2 * EDIST_F_W;
  localparam int FACTOR_BYTES = FACTOR_SQ_W / BYTE_W;
  localparam int PRODUCT_W = 2 * SUM_W;
  localparam int MARGIN_W = 2 * CHUNK_W;
  localparam int MARGIN_SQ_W = 2 * MARGIN_W;
  localparam int RHS_SHIFT = 2 * (EDIST_F_FRAC + GEO_FRAC);

  // F^2 * S - 2^24 * M^2 in two's complement, summed in segments for its sign
  localparam int LHS_W = FACTOR_SQ_W + SQUARE_W;
  localparam int LHS_ROWS = 4 * FACTOR_BYTES;
  localparam int RHS_ROWS = 8;
  localparam int DIFF_W = LHS_W + 1;
  localparam int SEG_W = 26;
  localparam int SEGS = (DIFF_W + SEG_W - 1) / SEG_W;
  localparam int TOP_W = DIFF_W - (SEGS - 1) * SEG_W;
  localparam int RHS_ROW_W = DIFF_W - RHS_SHIFT;

  typedef logic [DIFF_W-1:0] row_t;
  typedef logic [1:0][DIFF_W-1:0] row_pair_t;

  // One 3:2 level on three rows, carries shifted into place
  function automatic row_pair_t add3(input row_t a, input row_t b, input row_t c);
    row_pair_t result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // One 3:2 level on the first count rows, the rest passed through below them
  function automatic logic [MAX_ROWS-1:0][DIFF_W-1:0] compress(
      input logic [MAX_ROWS-1:0][DIFF_W-1:0] rows, input int count);
    logic [MAX_ROWS-1:0][DIFF_W-1:0] next;
    int groups;
    groups = count / 3;
    next   = '0;
    for (int group = 0; group < groups; group++) begin
      {next[2*group+1], next[2*group]} = add3(rows[3*group], rows[3*group+1], rows[3*group+2]);
    end
    for (int row = 3 * groups; row < count; row++) begin
      next[row-groups] = rows[row];
    end
    return next;
  endfunction

  // One partial product, a 16-bit chunk by a byte
  function automatic logic [PART_W-1:0] part(input logic [CHUNK_W-1:0] chunk,
                                             input logic [BYTE_W-1:0] value);
    return PART_W'(chunk) * PART_W'(value);
  endfunction

  // One partial product left as two rows, a sum and a carry, each below 2^24 because they add
  // up to the product
  function automatic row_pair_t part_rows(input logic [CHUNK_W-1:0] chunk,
                                          input logic [BYTE_W-1:0] value);
    logic [MAX_ROWS-1:0][DIFF_W-1:0] rows;
    rows = '0;
    for (int bit_index = 0; bit_index < BYTE_W; bit_index++) begin
      rows[bit_index] = value[bit_index] ? DIFF_W'(chunk) << bit_index : '0;
    end
    rows = compress(rows, 8);
    rows = compress(rows, 6);
    rows = compress(rows, 4);
    rows = compress(rows, 3);
    return {rows[1], rows[0]};
  endfunction

  // Both rows of a product moved into place
  function automatic row_pair_t placed(input row_pair_t rows, input int shift);
    return {rows[1] << shift, rows[0] << shift};
  endfunction

  // One byte of F^2 by the even or the odd chunks of S, which do not overlap in one row
  function automatic row_pair_t square_byte_rows(input logic [SQUARE_CHUNKS*CHUNK_W-1:0] square,
                                                 input logic [BYTE_W-1:0] value, input int shift,
                                                 input int parity);
    row_pair_t result;
    result = '0;
    for (int chunk = parity; chunk < SQUARE_CHUNKS; chunk += 2) begin
      row_pair_t rows;
      rows = placed(part_rows(square[chunk*CHUNK_W+:CHUNK_W], value), chunk * CHUNK_W + shift);
      result[0] |= rows[0];
      result[1] |= rows[1];
    end
    return result;
  endfunction

  // Products of a low and a high chunk, placed apart in one pair of rows
  function automatic row_pair_t chunk_pair_rows(
      input logic [CHUNK_W-1:0] low_chunk, input logic [BYTE_W-1:0] low_value, input int low_shift,
      input logic [CHUNK_W-1:0] high_chunk, input logic [BYTE_W-1:0] high_value,
      input int high_shift);
    row_pair_t low;
    row_pair_t high;
    low  = placed(part_rows(low_chunk, low_value), low_shift);
    high = placed(part_rows(high_chunk, high_value), high_shift);
    return low | high;
  endfunction

  // Square rows of one sum, from the square of u's low 32 bits by symmetry, u's top bit and s
  function automatic logic [AXIS_ROWS-1:0][SQUARE_W-1:0] square_rows(input logic [SXY_W-1:0] value);
    logic [AXIS_ROWS-1:0][SQUARE_W-1:0] rows;
    logic [3:0][1:0][DIFF_W-1:0] pairs;
    logic [MAG_W-1:0] magnitude;
    logic sign;
    logic top;
    logic [CHUNK_W-1:0] low_chunk;
    logic [CHUNK_W-1:0] high_chunk;
    logic [3:0][BYTE_W-1:0] bytes;
    sign = value[SXY_W-1];
    magnitude = value[MAG_W-1:0] ^ {MAG_W{sign}};
    top = magnitude[MAG_W-1];
    low_chunk = magnitude[CHUNK_W-1:0];
    high_chunk = magnitude[2*CHUNK_W-1:CHUNK_W];
    bytes = magnitude[2*CHUNK_W-1:0];
    pairs[0] = chunk_pair_rows(low_chunk, bytes[0], 0, high_chunk, bytes[2], 2 * CHUNK_W);
    pairs[1] =
        chunk_pair_rows(low_chunk, bytes[1], BYTE_W, high_chunk, bytes[3], 2 * CHUNK_W + BYTE_W);
    pairs[2] = placed(part_rows(low_chunk, bytes[2]), CHUNK_W + 1);
    pairs[3] = placed(part_rows(low_chunk, bytes[3]), CHUNK_W + BYTE_W + 1);
    for (int row = 0; row < 8; row++) begin
      rows[row] = SQUARE_W'(pairs[row/2][row%2]);
    end
    rows[8] = top ? SQUARE_W'(magnitude[2*CHUNK_W-1:0]) << (2 * CHUNK_W + 1) : '0;
    // The top bit's own square, 2^64, sits clear of 2u + 1 in the last row
    rows[9] = (top ? SQUARE_W'(1) << (4 * CHUNK_W) : '0)
        | (sign ? SQUARE_W'({magnitude, 1'b1}) : '0);
    return rows;
  endfunction

  // Stage 1, square rows, H - E and the two halves of F^2
  logic [MAX_CLUSTERS-1:0][SQUARE_ROWS-1:0][SQUARE_W-1:0] s1_square_rows_r;
  // Keep one energy register per instance, so that no input drives every multiplier
  (* keep *) sum_t [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s1_energy_r;
  sum_t [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s1_distance_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s1_above_r;
  logic [NUM_PAIRS-1:0][1:0][1:0][PART_W-1:0] s1_factor_part_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      s1_square_rows_r[lane][AXIS_ROWS-1:0] <= square_rows(i_sx[lane]);
      s1_square_rows_r[lane][SQUARE_ROWS-1:AXIS_ROWS] <= square_rows(i_sy[lane]);
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        for (int set = 0; set < 2; set++) begin
          logic above;
          above = i_threshold[inst][set] > i_energy[lane];
          s1_energy_r[lane][inst][set] <= i_energy[lane];
          s1_distance_r[lane][inst][set] <= above ? i_threshold[inst][set] - i_energy[lane] : '0;
          s1_above_r[lane][inst][set] <= above;
        end
      end
    end
    for (int inst = 0; inst < NUM_PAIRS; inst++) begin
      for (int set = 0; set < 2; set++) begin
        for (int half = 0; half < 2; half++) begin
          s1_factor_part_r[inst][set][half] <= PART_W'(i_factor[inst][set])
              * PART_W'(i_factor[inst][set][half*BYTE_W+:BYTE_W]);
        end
      end
    end
  end

  // Stage 2, square rows to four, margin rows, F^2
  logic [MAX_CLUSTERS-1:0][3:0][SQUARE_W-1:0] s2_square_rows_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][3:0][PRODUCT_W-1:0] s2_margin_rows_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s2_above_r;
  logic [NUM_PAIRS-1:0][1:0][FACTOR_SQ_W-1:0] s2_factor_sq_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      logic [MAX_ROWS-1:0][DIFF_W-1:0] rows;
      for (int row = 0; row < SQUARE_ROWS; row++) begin
        rows[row] = DIFF_W'(s1_square_rows_r[lane][row]);
      end
      rows = compress(rows, 20);
      rows = compress(rows, 14);
      rows = compress(rows, 10);
      rows = compress(rows, 7);
      rows = compress(rows, 5);
      for (int row = 0; row < 4; row++) begin
        s2_square_rows_r[lane][row] <= SQUARE_W'(rows[row]);
      end
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        for (int set = 0; set < 2; set++) begin
          sum_t distance;
          sum_t energy;
          distance = s1_distance_r[lane][inst][set];
          energy   = s1_energy_r[lane][inst][set];
          s2_margin_rows_r[lane][inst][set][0] <= PRODUCT_W'(part(
              distance[CHUNK_W-1:0], energy[BYTE_W-1:0]
          ));
          s2_margin_rows_r[lane][inst][set][1] <= PRODUCT_W'(part(
              distance[CHUNK_W-1:0], energy[2*BYTE_W-1:BYTE_W]
          )) << BYTE_W;
          s2_margin_rows_r[lane][inst][set][2] <=
              energy[SUM_W-1] ? PRODUCT_W'(distance[CHUNK_W-1:0]) << CHUNK_W : '0;
          s2_margin_rows_r[lane][inst][set][3] <=
              distance[SUM_W-1] ? PRODUCT_W'(energy) << CHUNK_W : '0;
          s2_above_r[lane][inst][set] <= s1_above_r[lane][inst][set];
        end
      end
    end
    for (int inst = 0; inst < NUM_PAIRS; inst++) begin
      for (int set = 0; set < 2; set++) begin
        s2_factor_sq_r[inst][set] <= FACTOR_SQ_W'(s1_factor_part_r[inst][set][0])
            + (FACTOR_SQ_W'(s1_factor_part_r[inst][set][1]) << BYTE_W);
      end
    end
  end

  // Stage 3, S = SX^2 + SY^2 with the upper half summed for either carry, and M. Each
  // instance and set takes its own copy of S and two of F^2, because a shared copy would
  // drive every multiplier of the next stage and miss the clock on fan-out alone.
  (* keep *) logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][SQUARE_W-1:0] s3_square_r;
  (* keep *) logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][1:0][FACTOR_SQ_W-1:0] s3_factor_sq_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][PRODUCT_W-1:0] s3_margin_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s3_above_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      logic [MAX_ROWS-1:0][DIFF_W-1:0] rows;
      logic [SQUARE_W-1:0] first;
      logic [SQUARE_W-1:0] second;
      logic [SQUARE_SPLIT:0] low;
      logic [SQUARE_W-SQUARE_SPLIT-1:0] high;
      logic [SQUARE_W-SQUARE_SPLIT-1:0] high_carry;
      rows = '0;
      for (int row = 0; row < 4; row++) begin
        rows[row] = DIFF_W'(s2_square_rows_r[lane][row]);
      end
      rows = compress(rows, 4);
      rows = compress(rows, 3);
      first = SQUARE_W'(rows[0]);
      second = SQUARE_W'(rows[1]);
      low = (SQUARE_SPLIT + 1)'(first[SQUARE_SPLIT-1:0])
          + (SQUARE_SPLIT + 1)'(second[SQUARE_SPLIT-1:0]);
      high = first[SQUARE_W-1:SQUARE_SPLIT] + second[SQUARE_W-1:SQUARE_SPLIT];
      high_carry = first[SQUARE_W-1:SQUARE_SPLIT] + second[SQUARE_W-1:SQUARE_SPLIT] + 1'b1;
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        for (int set = 0; set < 2; set++) begin
          logic [3:0][DIFF_W-1:0] margin_rows;
          s3_square_r[lane][inst][set] <= {
            low[SQUARE_SPLIT] ? high_carry : high, low[SQUARE_SPLIT-1:0]
          };
          s3_factor_sq_r[lane][inst][set] <= {2{s2_factor_sq_r[inst][set]}};
          for (int row = 0; row < 4; row++) begin
            margin_rows[row] = DIFF_W'(s2_margin_rows_r[lane][inst][set][row]);
          end
          {margin_rows[1], margin_rows[0]} = add3(margin_rows[0], margin_rows[1], margin_rows[2]);
          {margin_rows[1], margin_rows[0]} = add3(margin_rows[0], margin_rows[1], margin_rows[3]);
          s3_margin_r[lane][inst][set] <= PRODUCT_W'(margin_rows[0]) + PRODUCT_W'(margin_rows[1]);
          s3_above_r[lane][inst][set]  <= s2_above_r[lane][inst][set];
        end
      end
    end
  end

  // Stage 4, partial products of F^2 * S and of M^2, each as a sum and a carry row so that no
  // carry runs the length of a product. Even chunks of S take the first copy of F^2 and odd
  // chunks the second.
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][LHS_ROWS-1:0][LHS_W-1:0] s4_lhs_rows_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][RHS_ROWS-1:0][MARGIN_SQ_W-1:0] s4_rhs_rows_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s4_above_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        for (int set = 0; set < 2; set++) begin
          logic [SQUARE_CHUNKS*CHUNK_W-1:0] square;
          logic [1:0][FACTOR_SQ_W-1:0] factor_sq;
          logic [CHUNK_W-1:0] margin_low;
          logic [CHUNK_W-1:0] margin_high;
          logic [3:0][BYTE_W-1:0] margin_bytes;
          logic [3:0][1:0][DIFF_W-1:0] rhs_rows;
          square = (SQUARE_CHUNKS * CHUNK_W)'(s3_square_r[lane][inst][set]);
          factor_sq = s3_factor_sq_r[lane][inst][set];
          for (int index = 0; index < FACTOR_BYTES; index++) begin
            for (int parity = 0; parity < 2; parity++) begin
              row_pair_t rows;
              rows = square_byte_rows(square, factor_sq[parity][index*BYTE_W+:BYTE_W],
                                      index * BYTE_W, parity);
              s4_lhs_rows_r[lane][inst][set][4*index+2*parity]   <= LHS_W'(rows[0]);
              s4_lhs_rows_r[lane][inst][set][4*index+2*parity+1] <= LHS_W'(rows[1]);
            end
          end
          margin_low = s3_margin_r[lane][inst][set][CHUNK_W-1:0];
          margin_high = s3_margin_r[lane][inst][set][MARGIN_W-1:CHUNK_W];
          margin_bytes = s3_margin_r[lane][inst][set][MARGIN_W-1:0];
          rhs_rows[0] = chunk_pair_rows(margin_low, margin_bytes[0], 0, margin_high,
                                        margin_bytes[2], 2 * CHUNK_W);
          rhs_rows[1] = chunk_pair_rows(margin_low, margin_bytes[1], BYTE_W, margin_high,
                                        margin_bytes[3], 2 * CHUNK_W + BYTE_W);
          rhs_rows[2] = placed(part_rows(margin_low, margin_bytes[2]), CHUNK_W + 1);
          rhs_rows[3] = placed(part_rows(margin_low, margin_bytes[3]), CHUNK_W + BYTE_W + 1);
          for (int row = 0; row < RHS_ROWS; row++) begin
            s4_rhs_rows_r[lane][inst][set][row] <= MARGIN_SQ_W'(rhs_rows[row/2][row%2]);
          end
          s4_above_r[lane][inst][set] <= s3_above_r[lane][inst][set];
        end
      end
    end
  end

  // Stage 5, both sides to two rows each. The rows are kept wide enough that their sum
  // wraps only where the difference below wraps.
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][1:0][DIFF_W-1:0] s5_lhs_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][1:0][RHS_ROW_W-1:0] s5_rhs_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s5_above_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        for (int set = 0; set < 2; set++) begin
          logic [MAX_ROWS-1:0][DIFF_W-1:0] lhs_rows;
          logic [MAX_ROWS-1:0][DIFF_W-1:0] rhs_rows;
          lhs_rows = '0;
          rhs_rows = '0;
          for (int row = 0; row < LHS_ROWS; row++) begin
            lhs_rows[row] = DIFF_W'(s4_lhs_rows_r[lane][inst][set][row]);
          end
          for (int row = 0; row < RHS_ROWS; row++) begin
            rhs_rows[row] = DIFF_W'(s4_rhs_rows_r[lane][inst][set][row]);
          end
          lhs_rows = compress(lhs_rows, 16);
          lhs_rows = compress(lhs_rows, 11);
          lhs_rows = compress(lhs_rows, 8);
          lhs_rows = compress(lhs_rows, 6);
          lhs_rows = compress(lhs_rows, 4);
          lhs_rows = compress(lhs_rows, 3);
          rhs_rows = compress(rhs_rows, 8);
          rhs_rows = compress(rhs_rows, 6);
          rhs_rows = compress(rhs_rows, 4);
          rhs_rows = compress(rhs_rows, 3);
          for (int row = 0; row < 2; row++) begin
            s5_lhs_r[lane][inst][set][row] <= lhs_rows[row];
            s5_rhs_r[lane][inst][set][row] <= RHS_ROW_W'(rhs_rows[row]);
          end
          s5_above_r[lane][inst][set] <= s4_above_r[lane][inst][set];
        end
      end
    end
  end

  // Stage 6, F^2 * S - 2^24 * M^2 to two rows, then the segment sums. Each segment keeps
  // its carry out and whether it is all ones, and the top one its sign for either carry in.
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][SEGS-2:0] s6_generate_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][SEGS-2:0] s6_propagate_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0][1:0] s6_sign_r;
  logic [MAX_CLUSTERS-1:0][NUM_PAIRS-1:0][1:0] s6_above_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        for (int set = 0; set < 2; set++) begin
          logic [MAX_ROWS-1:0][DIFF_W-1:0] rows;
          logic [TOP_W-1:0] top;
          rows = '0;
          rows[0] = s5_lhs_r[lane][inst][set][0];
          rows[1] = s5_lhs_r[lane][inst][set][1];
          rows[2] = ~(DIFF_W'(s5_rhs_r[lane][inst][set][0]) << RHS_SHIFT);
          rows[3] = ~(DIFF_W'(s5_rhs_r[lane][inst][set][1]) << RHS_SHIFT);
          // Add the two ones that complete the negations
          rows[4] = DIFF_W'(2);
          rows = compress(rows, 5);
          rows = compress(rows, 4);
          rows = compress(rows, 3);
          for (int seg = 0; seg < SEGS - 1; seg++) begin
            logic [SEG_W:0] sum;
            sum = (SEG_W + 1)'(rows[0][seg*SEG_W+:SEG_W]) + (SEG_W + 1)'(rows[1][seg*SEG_W+:SEG_W]);
            s6_generate_r[lane][inst][set][seg]  <= sum[SEG_W];
            s6_propagate_r[lane][inst][set][seg] <= &sum[SEG_W-1:0];
          end
          top = rows[0][DIFF_W-1-:TOP_W] + rows[1][DIFF_W-1-:TOP_W];
          s6_sign_r[lane][inst][set][0] <= top[TOP_W-1];
          s6_sign_r[lane][inst][set][1] <= top[TOP_W-1] ^ (&top[TOP_W-2:0]);
          s6_above_r[lane][inst][set]   <= s5_above_r[lane][inst][set];
        end
      end
    end
  end

  // Pick the frame's parameters only at the end, to keep the commit switch out of
  // the multipliers
  logic [6:1] use_pending_r;

  always_ff @(posedge i_clk) begin
    use_pending_r <= {use_pending_r[5:1], i_use_pending};
  end

  // Stage 7, carry into the top segment and the decision
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        logic [1:0] pass;
        for (int set = 0; set < 2; set++) begin
          logic carry;
          carry = 1'b0;
          for (int seg = 0; seg < SEGS - 1; seg++) begin
            carry = s6_generate_r[lane][inst][set][seg]
                || (s6_propagate_r[lane][inst][set][seg] && carry);
          end
          pass[set] = !s6_above_r[lane][inst][set] || !s6_sign_r[lane][inst][set][carry];
        end
        o_pass[lane][inst][0] <= use_pending_r[6] ? pass[1] : pass[0];
        o_pass[lane][inst][1] <= pass[1];
      end
    end
  end

`ifndef SYNTHESIS
  // E * (H - E) is at most H^2 / 4, so the margin field holds it whenever H > E
  localparam longint SUM_LIMIT = (64'sd1 <<< SUM_W) - 1;

  initial begin
    a_margin_width : assert (((SUM_LIMIT * SUM_LIMIT) >>> 2) < (64'sd1 <<< MARGIN_W));
    a_chunk_split :
    assert (SXY_W == 2 * CHUNK_W + 2 && SUM_W == CHUNK_W + 1 && EDIST_F_W == CHUNK_W);
    a_lhs_fits : assert (2 * MARGIN_W + RHS_SHIFT < LHS_W);
    a_parts_apart : assert (PART_W <= 2 * CHUNK_W);
  end

`endif

endmodule

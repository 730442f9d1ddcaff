// Position reciprocal

module tct_position_recip
  import tct_pkg::*;
  import tct_position_rom_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  sum_t                   i_energy,
    output logic [RECIP_EXP_W-1:0] o_exponent,
    output logic [    RECIP_W-1:0] o_recip
);

  localparam int MANT_W = SUM_W;
  localparam int PROD_W = MANT_W + SEED_W;
  localparam int REFINED_W = SEED_W + PROD_W;
  localparam int RECIP_SHIFT = REFINED_W - RECIP_W - 1;
  localparam int SEED_SPLIT = SEED_W / 2;
  localparam int DIGIT_W = 8;
  localparam int DIFF_DIGITS = (PROD_W + DIGIT_W - 1) / DIGIT_W;

  logic [        RECIP_EXP_W-1:0] exponent;
  logic [             PROD_W-1:0] product;
  logic [DIFF_DIGITS*DIGIT_W-1:0] difference_digits;
  // The Newton product keeps only the bits of the reciprocal
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          REFINED_W-1:0] refined;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [        RECIP_EXP_W-1:0] s1_exponent_r;
  sum_t                           s1_energy_r;
  logic [             MANT_W-1:0] s2_mantissa_r;
  logic [             MANT_W-1:0] s3_mantissa_r;
  logic [             SEED_W-1:0] s3_seed_r;
  logic [             PROD_W-1:0] s4_product_high_r;
  logic [             PROD_W-1:0] s4_product_low_r;
  logic [             SEED_W-1:0] s4_seed_r;
  logic [             PROD_W-1:0] s5_difference_r;
  logic [             SEED_W-1:0] s5_seed_r;
  logic [     SEED_W+DIGIT_W-1:0] s6_refined_part_r [DIFF_DIGITS];

  // Find the leading one
  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (i_energy[bit_index]) begin
        exponent = RECIP_EXP_W'(bit_index);
      end
    end
  end

  // Stage 1, register the exponent
  always_ff @(posedge i_clk) begin
    s1_exponent_r <= exponent;
    s1_energy_r   <= i_energy;
  end

  // Stage 2, shift the leading one to the top
  always_ff @(posedge i_clk) begin
    s2_mantissa_r <= s1_energy_r << (RECIP_EXP_W'(SUM_W - 1) - s1_exponent_r);
  end

  // Stage 3, look up the seed by the bits below the leading one
  always_ff @(posedge i_clk) begin
    s3_mantissa_r <= s2_mantissa_r;
    s3_seed_r     <= recip_seed(s2_mantissa_r[MANT_W-2-:SEED_INDEX_W]);
  end

  // Stage 4, multiply the mantissa by each half of the seed
  always_ff @(posedge i_clk) begin
    s4_product_high_r <= PROD_W'(s3_mantissa_r) * PROD_W'(s3_seed_r[SEED_W-1:SEED_SPLIT]);
    s4_product_low_r  <= PROD_W'(s3_mantissa_r) * PROD_W'(s3_seed_r[SEED_SPLIT-1:0]);
    s4_seed_r         <= s3_seed_r;
  end

  // Stage 5, subtract the product from two. Two is 2^PROD_W, so the difference is the product negated
  // modulo 2^PROD_W; the product stays within 2^-9 of one.
  assign product = (s4_product_high_r << SEED_SPLIT) + s4_product_low_r;

  always_ff @(posedge i_clk) begin
    s5_difference_r <= -product;
    s5_seed_r       <= s4_seed_r;
  end

  // Stage 6, multiply the seed by each digit of the difference
  assign difference_digits = (DIFF_DIGITS * DIGIT_W)'(s5_difference_r);

  always_ff @(posedge i_clk) begin
    for (int digit = 0; digit < DIFF_DIGITS; digit++) begin
      s6_refined_part_r[digit] <= (SEED_W + DIGIT_W)'(s5_seed_r)
          * (SEED_W + DIGIT_W)'(difference_digits[digit*DIGIT_W+:DIGIT_W]);
    end
  end

  // Stage 7, add the digits
  always_comb begin
    refined = '0;
    for (int digit = 0; digit < DIFF_DIGITS; digit++) begin
      refined = refined + (REFINED_W'(s6_refined_part_r[digit]) << (digit * DIGIT_W));
    end
  end

  always_ff @(posedge i_clk) begin
    o_recip <= refined[RECIP_SHIFT+:RECIP_W];
  end

  assign o_exponent = s1_exponent_r;

`ifndef SYNTHESIS
  // Mark the stages that hold an energy taken since reset, because the data stages have no reset
  logic [7:1] normal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      normal_r <= '0;
    end else begin
      normal_r <= {normal_r[6:1], i_energy != '0};
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_mantissa_normal :
  assert property (normal_r[2] |-> s2_mantissa_r[MANT_W-1]);

  a_product_near_one :
  assert property (normal_r[4] |-> product[PROD_W-1:PROD_W-2] != 2'b00
                   && product[PROD_W-1:PROD_W-2] != 2'b11);

  a_recip_range :
  assert property (normal_r[7] |-> o_recip[RECIP_W-1]);
`endif

endmodule

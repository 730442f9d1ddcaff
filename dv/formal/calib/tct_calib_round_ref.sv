// Rounding reference

module tct_calib_round_ref
  import tct_pkg::*;
(
    input  logic signed [47:0] i_exact,
    output energy_t            o_energy
);

  localparam int WIDE_W = 48;
  localparam logic signed [WIDE_W-1:0] ONE = WIDE_W'(1);
  localparam logic signed [WIDE_W-1:0] HALF = ONE <<< (CAL_FRAC - 1);
  localparam logic signed [WIDE_W-1:0] LIMIT = (ONE <<< E_W) - ONE;

  logic signed [WIDE_W-1:0] floor_quotient;
  logic signed [WIDE_W-1:0] remainder;
  logic signed [WIDE_W-1:0] nearest;

  // Round half to even by the remainder of the floor division
  assign floor_quotient = i_exact >>> CAL_FRAC;
  assign remainder = i_exact - (floor_quotient <<< CAL_FRAC);

  always_comb begin
    nearest = floor_quotient;
    if ((remainder > HALF) || ((remainder == HALF) && floor_quotient[0])) begin
      nearest = floor_quotient + ONE;
    end
  end

  // Clamp to the energy range
  always_comb begin
    if (nearest < ONE) begin
      o_energy = energy_t'(1);
    end else if (nearest > LIMIT) begin
      o_energy = energy_t'(LIMIT);
    end else begin
      o_energy = energy_t'(nearest);
    end
  end

endmodule

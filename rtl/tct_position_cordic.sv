// Position angle and magnitude

module tct_position_cordic
  import tct_pkg::*;
  import tct_position_rom_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic signed [       SXY_W-1:0] i_sx,
    input  logic signed [       SXY_W-1:0] i_sy,
    output logic        [SXY_LENGTH_W-1:0] o_length,
    output logic        [CORDIC_MAG_W-1:0] o_magnitude,
    output logic signed [     ANGLE_W-1:0] o_angle
);

  localparam int NORM_W = CORDIC_W - 2;
  localparam int ROUND_SHIFT = ROTATION_FRAC - ANGLE_FRAC;
  localparam int ROUNDED_W = ROTATION_W - ROUND_SHIFT;
  localparam int ANGLE_LIMIT = 90 << ANGLE_FRAC;

  logic        [       SXY_W-2:0] magnitude_bits;
  logic        [SXY_LENGTH_W-1:0] length;
  // The rotation takes only the top bits of the normalized sums
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       SXY_W-1:0] shifted_x;
  logic        [       SXY_W-1:0] shifted_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      NORM_W-1:0] norm_x;
  logic        [      NORM_W-1:0] norm_y;
  logic signed [   ROUNDED_W-1:0] rounded;
  logic signed [       SXY_W-1:0] sx_r;
  logic signed [       SXY_W-1:0] sy_r;
  logic                           sums_zero_r;

  logic                           zero_r         [ROTATIONS+1];
  logic signed [    CORDIC_W-1:0] vector_x_r     [ROTATIONS+1];
  logic signed [    CORDIC_W-1:0] vector_y_r     [ROTATIONS+1];
  logic signed [  ROTATION_W-1:0] angle_r        [ROTATIONS+1];
  logic signed [    CORDIC_W-1:0] start_y;

  // Keep one copy of the sign of y for each adder of a stage. A single register that steers all
  // three adders misses the clock on its fan-out alone, and synthesis would merge equal copies.
  (* keep *)logic                           below_x_r      [  ROTATIONS];
  (* keep *)logic                           below_y_r      [  ROTATIONS];
  (* keep *)logic                           below_angle_r  [  ROTATIONS];

  // Count the significant bits of the larger sum
  assign magnitude_bits = (i_sx[SXY_W-2:0] ^ {(SXY_W - 1) {i_sx[SXY_W-1]}})
      | (i_sy[SXY_W-2:0] ^ {(SXY_W - 1) {i_sy[SXY_W-1]}});

  always_comb begin
    length = '0;
    for (int bit_index = 0; bit_index < SXY_W - 1; bit_index++) begin
      if (magnitude_bits[bit_index]) begin
        length = SXY_LENGTH_W'(bit_index + 1);
      end
    end
  end

  // Register the length beside the sums, because the count and the shift do not fit one stage
  always_ff @(posedge i_clk) begin
    sx_r        <= i_sx;
    sy_r        <= i_sy;
    sums_zero_r <= (i_sx == '0) && (i_sy == '0);
    o_length    <= length;
  end

  // Normalize both sums by one shift and keep the top bits
  assign shifted_x = sx_r << (SXY_LENGTH_W'(SXY_W - 1) - o_length);
  assign shifted_y = sy_r << (SXY_LENGTH_W'(SXY_W - 1) - o_length);
  assign norm_x = shifted_x[SXY_W-1-:NORM_W];
  assign norm_y = shifted_y[SXY_W-1-:NORM_W];

  // Turn the vector into the right half plane. The complement stands in for the negation, one
  // step short of it, to keep an adder out of this stage.
  assign start_y = CORDIC_W'($signed(sy_r[SXY_W-1] ? ~norm_x : norm_x));

  always_ff @(posedge i_clk) begin
    vector_x_r[0]    <= CORDIC_W'($signed(sy_r[SXY_W-1] ? ~norm_y : norm_y));
    vector_y_r[0]    <= start_y;
    angle_r[0]       <= '0;
    zero_r[0]        <= sums_zero_r;
    below_x_r[0]     <= start_y[CORDIC_W-1];
    below_y_r[0]     <= start_y[CORDIC_W-1];
    below_angle_r[0] <= start_y[CORDIC_W-1];
  end

  // Rotate toward the x axis, one step per stage
  for (genvar step = 0; step < ROTATIONS; step++) begin : g_step
    logic signed [  CORDIC_W-1:0] shift_x;
    logic signed [  CORDIC_W-1:0] shift_y;
    logic signed [  CORDIC_W-1:0] next_x;
    logic signed [  CORDIC_W-1:0] next_y;
    logic signed [ROTATION_W-1:0] step_angle;
    logic signed [ROTATION_W-1:0] next_angle;

    assign shift_x = vector_x_r[step] >>> step;
    assign shift_y = vector_y_r[step] >>> step;
    assign next_x = below_x_r[step] ? vector_x_r[step] - shift_y : vector_x_r[step] + shift_y;
    assign next_y = below_y_r[step] ? vector_y_r[step] + shift_x : vector_y_r[step] - shift_x;
    assign step_angle = $signed(rotation_angle(step));
    assign next_angle = below_angle_r[step] ? angle_r[step] - step_angle : angle_r[step] + step_angle;

    always_ff @(posedge i_clk) begin
      vector_x_r[step+1] <= next_x;
      vector_y_r[step+1] <= next_y;
      angle_r[step+1]    <= next_angle;
      zero_r[step+1]     <= zero_r[step];
    end

    if (step + 1 < ROTATIONS) begin : g_below
      always_ff @(posedge i_clk) begin
        below_x_r[step+1]     <= next_y[CORDIC_W-1];
        below_y_r[step+1]     <= next_y[CORDIC_W-1];
        below_angle_r[step+1] <= next_y[CORDIC_W-1];
      end
    end
  end

  assign o_magnitude = vector_x_r[ROTATIONS][CORDIC_MAG_W-1:0];

  // Round the angle to the output step and clamp it to a quarter turn
  assign rounded = ROUNDED_W'((angle_r[ROTATIONS] + ROTATION_W'(1 << (ROUND_SHIFT - 1)))
                              >>> ROUND_SHIFT);

  always_ff @(posedge i_clk) begin
    if (zero_r[ROTATIONS]) begin
      o_angle <= '0;
    end else if (rounded > ROUNDED_W'(ANGLE_LIMIT)) begin
      o_angle <= ANGLE_W'(ANGLE_LIMIT);
    end else if (rounded < -ROUNDED_W'(ANGLE_LIMIT)) begin
      o_angle <= -ANGLE_W'(ANGLE_LIMIT);
    end else begin
      o_angle <= ANGLE_W'(rounded);
    end
  end

`ifndef SYNTHESIS
  // Mark the stages filled since reset, because the data stages have no reset
  logic [ROTATIONS+1:0] filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else begin
      filled_r <= {filled_r[ROTATIONS:0], 1'b1};
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_right_half_plane :
  assert property (filled_r[1] |-> !vector_x_r[0][CORDIC_W-1]);

  a_start_fits :
  assert property (filled_r[1] |-> vector_x_r[0] <= CORDIC_W'(1 << NORM_W - 1)
                   && vector_y_r[0] <= CORDIC_W'(1 << NORM_W - 1)
                   && vector_y_r[0] >= -CORDIC_W'(1 << NORM_W - 1));

  a_magnitude_fits :
  assert property (filled_r[ROTATIONS+1] |-> !vector_x_r[ROTATIONS][CORDIC_W-1]);
`endif

endmodule

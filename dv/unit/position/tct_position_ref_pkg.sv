// Position reference model

package tct_position_ref_pkg;
  import tct_pkg::*;

  localparam int PITCH = 120;
  localparam int GAP = 160;
  localparam int ROTATIONS = 18;
  localparam longint GAIN = 636751;
  localparam int ANGLE_LIMIT = 23040;
  localparam longint XY_LIMIT = 131071;
  localparam longint RADIUS_LIMIT = 262143;

  typedef longint geo_table_t[];

  // Rotation angles, typed in from the specification
  localparam longint ATAN[ROTATIONS] = '{
      11796480,
      6963869,
      3679517,
      1867780,
      937515,
      469214,
      234664,
      117339,
      58671,
      29335,
      14668,
      7334,
      3667,
      1833,
      917,
      458,
      229,
      115
  };

  function automatic longint default_col(int col);
    return longint'(PITCH * (2 * col - COLS + 1));
  endfunction

  function automatic longint default_row(int row);
    return longint'(PITCH * (2 * row - ROWS + 1) + ((row >= HALF_ROWS) ? GAP : -GAP));
  endfunction

  // Floor of value times 2^shift, for either sign of shift
  function automatic longint scale(longint value, int shift);
    if (shift >= 0) begin
      return value <<< shift;
    end
    return value >>> (-shift);
  endfunction

  function automatic int bit_length(longint value);
    longint magnitude;
    int length;
    magnitude = (value < 0) ? -value - 1 : value;
    length = 0;
    while (magnitude != 0) begin
      length++;
      magnitude = magnitude >> 1;
    end
    return length;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Reciprocal R of the energy, with R * 2^-(22+p) close to 1/E
  function automatic longint reciprocal(longint energy);
    int p;
    longint mantissa;
    longint seed_index;
    longint seed;
    p = bit_length(energy) - 1;
    mantissa = energy <<< (16 - p);
    seed_index = (mantissa >>> 7) - 512;
    seed = ((longint'(1) <<< 25) + 1025 + 2 * seed_index) / (2 * (1025 + 2 * seed_index));
    return (seed * ((longint'(1) <<< 31) - mantissa * seed)) >>> 22;
  endfunction

  // Position of one cluster under the given tables, step by step as specified
  function automatic position_t evaluate(cluster_t cluster, longint col_table[COLS],
                                         longint row_table[ROWS]);
    position_t result;
    longint sx;
    longint sy;
    longint energy;
    int p;
    longint recip;
    longint quotient;
    longint centroid[2];
    int length;
    longint vector_x;
    longint vector_y;
    longint angle_sum;
    longint next_x;
    longint rounded;
    longint gain_recip;
    int shift;
    longint radius;

    // Weighted sums
    sx = 0;
    sy = 0;
    for (int k = 0; k < 3; k++) begin
      int col;
      int row;
      col = int'(cluster.col) - 1 + k;
      row = int'(cluster.row) - 1 + k;
      if (col >= 0 && col < COLS) sx += longint'(cluster.colsum[k]) * col_table[col];
      if (row >= 0 && row < ROWS) sy += longint'(cluster.rowsum[k]) * row_table[row];
    end

    // Reciprocal
    energy = longint'(cluster.energy);
    p = bit_length(energy) - 1;
    recip = reciprocal(energy);

    // Centroid
    foreach (centroid[axis]) begin
      quotient = scale((axis == 0) ? sx : sy, 8 - p);
      centroid[axis] =
          clamp((quotient * recip + (longint'(1) <<< 27)) >>> 28, -XY_LIMIT - 1, XY_LIMIT);
    end

    // Vector in the right half plane
    length   = (bit_length(sx) > bit_length(sy)) ? bit_length(sx) : bit_length(sy);
    vector_x = scale(sy, 24 - length);
    vector_y = scale(sx, 24 - length);
    if (sy < 0) begin
      vector_x = -vector_x - 1;
      vector_y = -vector_y - 1;
    end

    // Rotation
    angle_sum = 0;
    for (int n = 0; n < ROTATIONS; n++) begin
      if (vector_y >= 0) begin
        next_x   = vector_x + (vector_y >>> n);
        vector_y = vector_y - (vector_x >>> n);
        angle_sum += ATAN[n];
      end else begin
        next_x   = vector_x - (vector_y >>> n);
        vector_y = vector_y + (vector_x >>> n);
        angle_sum -= ATAN[n];
      end
      vector_x = next_x;
    end

    // Angle and radius
    rounded = clamp((angle_sum + 512) >>> 10, -ANGLE_LIMIT, ANGLE_LIMIT);
    if (sx == 0 && sy == 0) rounded = 0;
    gain_recip = (recip * GAIN) >>> 20;
    shift = 44 + p - length;
    radius =
        clamp((vector_x * gain_recip + (longint'(1) <<< (shift - 1))) >>> shift, 0, RADIUS_LIMIT);

    result.sx = SXY_W'(sx);
    result.sy = SXY_W'(sy);
    result.x = XY_W'(centroid[0]);
    result.y = XY_W'(centroid[1]);
    result.radius = RADIUS_W'(radius);
    result.angle = ANGLE_W'(rounded);
    return result;
  endfunction

endpackage

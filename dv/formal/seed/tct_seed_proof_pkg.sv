// Seed proof helpers

package tct_seed_proof_pkg;
  import tct_pkg::*;

  // Mark the 3x3 neighbourhood of a seed map, within the half
  function automatic logic [HALF_XTALS-1:0] spread(input logic [HALF_XTALS-1:0] seeds);
    logic [HALF_XTALS-1:0] area;
    area = '0;
    for (int col = 0; col < COLS; col++) begin
      for (int row = 0; row < HALF_ROWS; row++) begin
        for (int dc = -1; dc <= 1; dc++) begin
          for (int dr = -1; dr <= 1; dr++) begin
            if (col + dc >= 0 && col + dc < COLS && row + dr >= 0 && row + dr < HALF_ROWS) begin
              if (seeds[(col+dc)*HALF_ROWS+row+dr]) begin
                area[col*HALF_ROWS+row] = 1'b1;
              end
            end
          end
        end
      end
    end
    return area;
  endfunction

endpackage

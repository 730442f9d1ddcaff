// Seed proof helpers

package tct_seed_proof_pkg;
  import tct_pkg::*;

  localparam int SLOT_W = $clog2(HISTORY_FRAMES);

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

  // Tell whether a hit of the window stays behind the seed of its centre. On equal energy the
  // older frame wins, and in one frame the lower position.
  function automatic logic behind(input energy_t energy, input energy_t seed_energy,
                                  input logic newer, input logic same_frame,
                                  input logic higher_position);
    return energy < seed_energy
        || (energy == seed_energy && (newer || (same_frame && higher_position)));
  endfunction

  // Mark the hits that lead by the best hit of each crystal, ranked by energy, then age, then the
  // lower position
  function automatic logic [HALF_XTALS-1:0] key_rank(input energy_t [HALF_XTALS-1:0] energy,
                                                     input logic [HALF_XTALS-1:0][SLOT_W-1:0] slot,
                                                     input logic [HALF_XTALS-1:0] cand);
    logic [HALF_XTALS-1:0] leads;
    for (int pos = 0; pos < HALF_XTALS; pos++) begin
      logic [HALF_XTALS-1:0] area;
      area = spread(HALF_XTALS'(1) << pos);
      leads[pos] = cand[pos] && energy[pos] != '0;
      for (int other = 0; other < HALF_XTALS; other++) begin
        if (area[other] && other != pos && ({energy[other], slot[other]} > {energy[pos], slot[pos]}
            || ({energy[other], slot[other]} == {energy[pos], slot[pos]} && other < pos))) begin
          leads[pos] = 1'b0;
        end
      end
    end
    return leads;
  endfunction

endpackage

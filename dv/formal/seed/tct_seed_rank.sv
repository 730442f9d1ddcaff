// Seed ranking over a copied history

module tct_seed_rank
  import tct_pkg::*;
  import tct_seed_proof_pkg::*;
(
    input  logic    [HISTORY_FRAMES-1:0]                 i_valid,
    input  frame_t  [HISTORY_FRAMES-1:0]                 i_frame,
    input  energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0] i_energy,
    input  frame_t                                       i_candidate,
    input  logic    [           K_W-1:0]                 i_window,
    output logic    [HISTORY_FRAMES-1:0]                 o_in_window,
    output logic    [HISTORY_FRAMES-1:0]                 o_same_frame,
    output logic    [    HALF_XTALS-1:0]                 o_leads,
    output energy_t [    HALF_XTALS-1:0]                 o_best_energy,
    output logic    [    HALF_XTALS-1:0][    SLOT_W-1:0] o_best_slot,
    output logic    [    HALF_XTALS-1:0]                 o_best_cand,
    output logic    [    HALF_XTALS-1:0]                 o_key_leads
);

  frame_t [HISTORY_FRAMES-1:0] distance;
  logic [HISTORY_FRAMES-1:0] newer;
  energy_t [HALF_XTALS-1:0] seed_energy;

  // Place each frame against the candidate frame and its window
  always_comb begin
    for (int entry = 0; entry < HISTORY_FRAMES; entry++) begin
      distance[entry] = i_frame[entry] - i_candidate;
      o_same_frame[entry] = i_valid[entry] && distance[entry] == '0;
      newer[entry] = distance[entry] != '0 && !distance[entry][FRAME_W-1];
      o_in_window[entry] = i_valid[entry] && (distance[entry] <= FRAME_W'(i_window)
          || -distance[entry] <= FRAME_W'(i_window));
    end
  end

  // Rank every hit of the window against each hit of the candidate frame
  always_comb begin
    for (int pos = 0; pos < HALF_XTALS; pos++) begin
      logic [HALF_XTALS-1:0] area;
      area = spread(HALF_XTALS'(1) << pos);
      seed_energy[pos] = '0;
      for (int entry = 0; entry < HISTORY_FRAMES; entry++) begin
        if (o_same_frame[entry]) begin
          seed_energy[pos] = i_energy[entry][pos];
        end
      end
      o_leads[pos] = seed_energy[pos] != '0;
      for (int other = 0; other < HALF_XTALS; other++) begin
        for (int entry = 0; entry < HISTORY_FRAMES; entry++) begin
          if (area[other] && o_in_window[entry] && !(other == pos && o_same_frame[entry])
              && !behind(
                  i_energy[entry][other],
                  seed_energy[pos],
                  newer[entry],
                  o_same_frame[entry],
                  other > pos
              )) begin
            o_leads[pos] = 1'b0;
          end
        end
      end
    end
  end

  // Pick the best hit of each crystal, the oldest of equal energy
  // Frames outside the window count as empty, so a crystal without hits takes the oldest slot.
  always_comb begin
    for (int pos = 0; pos < HALF_XTALS; pos++) begin
      o_best_energy[pos] = '0;
      o_best_slot[pos]   = '0;
      o_best_cand[pos]   = 1'b0;
      for (int entry = 0; entry < HISTORY_FRAMES; entry++) begin
        if ((o_in_window[entry] ? i_energy[entry][pos] : '0) >= o_best_energy[pos]) begin
          o_best_energy[pos] = o_in_window[entry] ? i_energy[entry][pos] : '0;
          o_best_slot[pos]   = SLOT_W'(entry);
          o_best_cand[pos]   = o_same_frame[entry];
        end
      end
    end
  end

  assign o_key_leads = key_rank(o_best_energy, o_best_slot, o_best_cand);

endmodule

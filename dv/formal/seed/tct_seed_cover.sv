// Seed proof covers

module tct_seed_cover
  import tct_pkg::*;
  import tct_seed_proof_pkg::*;
(
    input logic                                                         i_clk,
    input logic                                                         started_r,
    input logic                                                         seed_valid,
    input frame_t                                                       seed_frame,
    input logic                                                         seed_top,
    input logic    [    HALF_XTALS-1:0]                                 seed_map,
    input logic    [           K_W-1:0]                                 out_window,
    input logic    [               1:0][           3:0]                 kept_valid_r,
    input frame_t  [               1:0][           3:0]                 kept_frame_r,
    input logic    [               1:0][           3:0][       K_W-1:0] kept_window_r,
    input logic    [               1:0][           3:0][HALF_XTALS-1:0] kept_seed_r,
    input logic                                                         eval_top,
    input frame_t                                                       eval_frame,
    input energy_t                                                      eval_threshold,
    input logic    [HISTORY_FRAMES-1:0]                                 eval_mask,
    input logic    [HISTORY_FRAMES-1:0]                                 eval_cand,
    input energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0]                 history_top,
    input frame_t  [HISTORY_FRAMES-2:0]                                 history_frame
);

  // The top half leaves four cycles after its evaluation
  localparam int TOP_DELAY = 4;
  localparam int CAND_SLOTS = EVAL_OFFSET + 1;

  energy_t [HALF_XTALS-1:0] cand_energy;
  energy_t [HALF_XTALS-1:0] next_energy;
  logic next_in_window;
  logic [HALF_XTALS-1:0] larger_next;
  logic [HALF_XTALS-1:0] equal_next;
  logic [HALF_XTALS-1:0] equal_same;
  logic [TOP_DELAY-1:0][HALF_XTALS-1:0] larger_next_r;
  logic [TOP_DELAY-1:0][HALF_XTALS-1:0] equal_next_r;
  logic [TOP_DELAY-1:0][HALF_XTALS-1:0] equal_same_r;
  frame_t last_distance;
  logic [HALF_XTALS-1:0] last_area;

  // Take the candidate frame and the next one from the history at the top half evaluation
  // The candidate sits in one of the first five slots, and the next frame in the slot before it.
  always_comb begin
    cand_energy = '0;
    next_energy = '0;
    next_in_window = 1'b0;
    for (int slot = 1; slot < CAND_SLOTS; slot++) begin
      if (eval_cand[slot]) begin
        cand_energy = history_top[slot];
        next_energy = history_top[slot-1];
        next_in_window = eval_mask[slot-1] && history_frame[slot-1] == eval_frame + FRAME_W'(1);
      end
    end
  end

  // Mark hits of the candidate frame that lead their own 3x3 window in that frame, and those with
  // a neighbour of equal energy in the same or the next frame
  always_comb begin
    for (int pos = 0; pos < HALF_XTALS; pos++) begin
      logic [HALF_XTALS-1:0] area;
      logic leads;
      logic larger;
      logic equal_later;
      logic equal_now;
      area = spread(HALF_XTALS'(1) << pos);
      leads = cand_energy[pos] != '0 && cand_energy[pos] >= eval_threshold;
      larger = 1'b0;
      equal_later = 1'b0;
      equal_now = 1'b0;
      for (int other = 0; other < HALF_XTALS; other++) begin
        if (area[other]) begin
          if (other != pos && cand_energy[other] >= cand_energy[pos]) begin
            leads = 1'b0;
          end
          if (other != pos && cand_energy[other] == cand_energy[pos]) begin
            equal_now = 1'b1;
          end
          if (next_energy[other] > cand_energy[pos]) begin
            larger = 1'b1;
          end
          if (next_energy[other] == cand_energy[pos]) begin
            equal_later = 1'b1;
          end
        end
      end
      larger_next[pos] = eval_top && next_in_window && leads && larger;
      equal_next[pos]  = eval_top && next_in_window && cand_energy[pos] != '0 && equal_later;
      equal_same[pos]  = eval_top && cand_energy[pos] != '0 && equal_now;
    end
  end

  // Carry the marks to the output of the top half
  always_ff @(posedge i_clk) begin
    larger_next_r <= {larger_next_r[TOP_DELAY-2:0], larger_next};
    equal_next_r  <= {equal_next_r[TOP_DELAY-2:0], equal_next};
    equal_same_r  <= {equal_same_r[TOP_DELAY-2:0], equal_same};
  end

  assign last_distance = seed_frame - kept_frame_r[seed_top][0];
  assign last_area = spread(kept_seed_r[seed_top][0]);

  // Seeds leave, alone and several in one frame
  c_seed :
  cover property (@(posedge i_clk) started_r && seed_valid && seed_map != '0);

  c_seeds_in_frame :
  cover property (@(posedge i_clk) started_r && seed_valid && $countones(seed_map) > 1);

  // A seed of the half one frame after the last seeds, and one inside both time windows
  c_seeds_next_frame :
  cover property (@(posedge i_clk) started_r && seed_valid && seed_map != '0
      && kept_valid_r[seed_top][0] && kept_seed_r[seed_top][0] != '0
      && last_distance == FRAME_W'(1));

  c_seed_in_time_window :
  cover property (@(posedge i_clk) started_r && seed_valid && seed_map != '0
      && kept_valid_r[seed_top][0] && kept_seed_r[seed_top][0] != '0 && last_distance != '0
      && last_distance <= FRAME_W'(out_window)
      && last_distance <= FRAME_W'(kept_window_r[seed_top][0]) && (seed_map & last_area) == '0);

  // A seed after a commit changed the hit window
  c_window_change :
  cover property (@(posedge i_clk) started_r && seed_valid && seed_map != '0
      && kept_valid_r[seed_top][0] && out_window != kept_window_r[seed_top][0]);

  // A hit that leads its own frame is beaten by a larger hit one frame later
  c_larger_next :
  cover property (@(posedge i_clk) started_r && seed_valid && seed_top
      && larger_next_r[TOP_DELAY-1] != '0);

  // A seed with a neighbour of equal energy in the next frame, and in its own frame
  c_equal_next :
  cover property (@(posedge i_clk) started_r && seed_valid && seed_top
      && (equal_next_r[TOP_DELAY-1] & seed_map) != '0);

  c_equal_same :
  cover property (@(posedge i_clk) started_r && seed_valid && seed_top
      && (equal_same_r[TOP_DELAY-1] & seed_map) != '0);

endmodule

bind tct_seed_check tct_seed_cover u_cover (
    .i_clk         (i_clk),
    .started_r     (started_r),
    .seed_valid    (seed_valid),
    .seed_frame    (seed_frame),
    .seed_top      (seed_top),
    .seed_map      (seed_map),
    .out_window    (out_window),
    .kept_valid_r  (kept_valid_r),
    .kept_frame_r  (kept_frame_r),
    .kept_window_r (kept_window_r),
    .kept_seed_r   (kept_seed_r),
    .eval_top      (u_dut.eval_top_r),
    .eval_frame    (u_dut.eval_frame_r),
    .eval_threshold(u_dut.eval_threshold_r),
    .eval_mask     (u_dut.eval_mask_r),
    .eval_cand     (u_dut.eval_cand_r),
    .history_top   (u_dut.u_history.top_r),
    .history_frame (u_dut.u_history.slot_frame_r)
);

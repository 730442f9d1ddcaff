// Seed ranking proof

module tct_seed_rank_check
  import tct_pkg::*;
  import tct_seed_proof_pkg::*;
#(
    parameter int LEVEL_W = 2
) (
    input logic    [HISTORY_FRAMES-1:0]                              i_valid,
    input frame_t  [HISTORY_FRAMES-1:0]                              i_frame,
    input logic    [HISTORY_FRAMES-1:0][HALF_XTALS-1:0][LEVEL_W-1:0] i_level,
    input frame_t                                                    i_candidate,
    input logic    [           K_W-1:0]                              i_window,
    input logic    [   HALF_XTAL_W-1:0]                              i_position,
    input logic    [   HALF_XTAL_W-1:0]                              i_other_position,
    input frame_t                                                    i_frame_a,
    input frame_t                                                    i_frame_b,
    input energy_t                                                   i_energy_a,
    input energy_t                                                   i_energy_b,
    input logic    [           K_W-1:0]                              i_window_a,
    input logic    [           K_W-1:0]                              i_window_b
);

  localparam int STEP_MAX = ALIGN_DELAY_MAX - ALIGN_DELAY_MIN + 1;

  energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0] energy;
  logic    [HISTORY_FRAMES-2:0]                 step_ok;
  logic    [    HALF_XTALS-1:0]                 leads;
  logic    [    HALF_XTALS-1:0]                 key_leads;
  frame_t                                       distance;
  logic                                         neighbours;
  logic                                         near_in_time;
  logic                                         b_behind;
  logic                                         a_behind;

  // Take any history of released frames in order, with the energy levels of the harness, and a
  // clamped window
  for (genvar entry = 0; entry < HISTORY_FRAMES; entry++) begin : g_entry
    for (genvar pos = 0; pos < HALF_XTALS; pos++) begin : g_pos
      assign energy[entry][pos] = {i_level[entry][pos], (E_W - LEVEL_W)'(0)};
    end
  end

  always_comb begin
    for (int entry = 0; entry < HISTORY_FRAMES - 1; entry++) begin
      step_ok[entry] = !i_valid[entry+1] || (i_frame[entry] != i_frame[entry+1]
          && frame_t'(i_frame[entry] - i_frame[entry+1]) <= FRAME_W'(STEP_MAX));
    end
  end

  always_comb begin
    assume (step_ok == '1 && (i_valid & (i_valid + 1'b1)) == '0 && i_window <= K_W'(K_MAX));
  end

  tct_seed_rank u_rank (
      .i_valid      (i_valid),
      .i_frame      (i_frame),
      .i_energy     (energy),
      .i_candidate  (i_candidate),
      .i_window     (i_window),
      .o_in_window  (),
      .o_same_frame (),
      .o_leads      (leads),
      .o_best_energy(),
      .o_best_slot  (),
      .o_best_cand  (),
      .o_key_leads  (key_leads)
  );

  // A hit that leads by the best hit of each crystal leads every hit of its window
  always_comb begin
    a_key_leads : assert ((key_leads & ~leads) == '0);
  end

  // Place two hits, each in the window of the other
  assign distance = i_frame_b - i_frame_a;
  assign neighbours = spread(HALF_XTALS'(1) << i_position) [i_other_position];
  assign near_in_time = (distance <= FRAME_W'(i_window_a) || -distance <= FRAME_W'(i_window_a))
      && (distance <= FRAME_W'(i_window_b) || -distance <= FRAME_W'(i_window_b));

  // Rank each hit against the other as its own seed would
  assign b_behind = behind(
      i_energy_b,
      i_energy_a,
      distance != '0 && !distance[FRAME_W-1],
      distance == '0,
      i_other_position > i_position
  );
  assign a_behind = behind(
      i_energy_a,
      i_energy_b,
      distance != '0 && distance[FRAME_W-1],
      distance == '0,
      i_position > i_other_position
  );

  // Two distinct hits in each other's window never both lead
  always_comb begin
    if (neighbours && near_in_time && (i_position != i_other_position || distance != '0)) begin
      a_not_both : assert (!(b_behind && a_behind));
    end
  end

endmodule

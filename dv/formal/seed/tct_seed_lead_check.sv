// Seed lead proof checks

module tct_seed_lead_check
  import tct_pkg::*;
  import tct_seed_proof_pkg::*;
(
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         started_r,
    input logic                                         i_rel_valid,
    input logic                                         phase_r,
    input logic                                         rel_phase_r,
    input frame_t                                       rel_frame,
    input energy_t [     NUM_XTALS-1:0]                 rel_energy,
    input logic                                         released_r,
    input frame_t                                       last_frame_r,
    input logic    [           K_W-1:0]                 active_window_r,
    input logic    [           K_W-1:0]                 eval_window_r,
    input logic                                         seed_valid,
    input logic    [    HALF_XTALS-1:0]                 seed_map,
    input logic    [           K_W-1:0]                 hit_window,
    input energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0] history_top,
    input energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0] history_bottom,
    input frame_t  [HISTORY_FRAMES-2:0]                 history_frame,
    input logic    [HISTORY_FRAMES-2:0]                 history_valid,
    input logic                                         eval_top,
    input logic                                         eval_bottom,
    input logic    [HISTORY_FRAMES-1:0]                 eval_mask,
    input logic    [HISTORY_FRAMES-1:0]                 eval_cand,
    input logic    [               3:0]                 side_valid,
    input logic    [    HALF_XTALS-1:0]                 window_seed,
    input energy_t [    HALF_XTALS-1:0]                 best_energy,
    input logic    [    HALF_XTALS-1:0][    SLOT_W-1:0] best_slot,
    input logic    [    HALF_XTALS-1:0]                 best_cand
);

  localparam int STEP_MAX = ALIGN_DELAY_MAX - ALIGN_DELAY_MIN + 1;
  // The best hit of each crystal is registered two cycles after the ranking, and the seeds one and
  // two cycles after that
  localparam int BEST_DELAY = 2;
  localparam int SEED_DELAY = 2;

  logic    [HISTORY_FRAMES-1:0]                             copy_valid_r;
  frame_t  [HISTORY_FRAMES-1:0]                             copy_frame_r;
  energy_t [HISTORY_FRAMES-1:0][ NUM_XTALS-1:0]             copy_energy_r;
  energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0]             copy_half;
  logic                                                     top_r;
  frame_t                                                   candidate_r;
  logic    [HISTORY_FRAMES-1:0]                             in_window;
  logic    [HISTORY_FRAMES-1:0]                             same_frame;
  energy_t [    HALF_XTALS-1:0]                             rank_energy;
  logic    [    HALF_XTALS-1:0][    SLOT_W-1:0]             rank_slot;
  logic    [    HALF_XTALS-1:0]                             rank_cand;
  energy_t [    BEST_DELAY-1:0][HALF_XTALS-1:0]             rank_energy_r;
  logic    [    BEST_DELAY-1:0][HALF_XTALS-1:0][SLOT_W-1:0] rank_slot_r;
  logic    [    BEST_DELAY-1:0][HALF_XTALS-1:0]             rank_cand_r;
  logic    [    SEED_DELAY-1:0][HALF_XTALS-1:0]             key_leads_r;
  logic    [HISTORY_FRAMES-2:0]                             step_ok;
  logic    [HISTORY_FRAMES-1:0]                             history_ok;

  // Copy every release apart from the unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_valid_r <= '0;
    end else if (i_rel_valid) begin
      copy_valid_r <= {copy_valid_r[HISTORY_FRAMES-2:0], 1'b1};
    end
    if (i_rel_valid) begin
      copy_frame_r  <= {copy_frame_r[HISTORY_FRAMES-2:0], rel_frame};
      copy_energy_r <= {copy_energy_r[HISTORY_FRAMES-2:0], rel_energy};
    end
  end

  // Rank the top half in the cycle after the release, and the bottom half in the next
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_r <= 1'b0;
    end else begin
      top_r <= i_rel_valid;
    end
    if (i_rel_valid) begin
      candidate_r <= rel_frame - FRAME_W'(EVAL_OFFSET);
    end
  end

  always_comb begin
    for (int entry = 0; entry < HISTORY_FRAMES; entry++) begin
      for (int col = 0; col < COLS; col++) begin
        for (int row = 0; row < HALF_ROWS; row++) begin
          copy_half[entry][col*HALF_ROWS+row] =
              copy_energy_r[entry][col*ROWS+(top_r ? HALF_ROWS : 0)+row];
        end
      end
    end
  end

  tct_seed_rank u_rank (
      .i_valid      (copy_valid_r),
      .i_frame      (copy_frame_r),
      .i_energy     (copy_half),
      .i_candidate  (candidate_r),
      .i_window     (eval_window_r),
      .o_in_window  (in_window),
      .o_same_frame (same_frame),
      .o_leads      (),
      .o_best_energy(rank_energy),
      .o_best_slot  (rank_slot),
      .o_best_cand  (rank_cand),
      .o_key_leads  ()
  );

  // Carry the ranking beside the unit pipeline
  always_ff @(posedge i_clk) begin
    rank_energy_r <= {rank_energy_r[BEST_DELAY-2:0], rank_energy};
    rank_slot_r <= {rank_slot_r[BEST_DELAY-2:0], rank_slot};
    rank_cand_r <= {rank_cand_r[BEST_DELAY-2:0], rank_cand};
    key_leads_r <= {
      key_leads_r[SEED_DELAY-2:0],
      key_rank(rank_energy_r[BEST_DELAY-1], rank_slot_r[BEST_DELAY-1], rank_cand_r[BEST_DELAY-1])
    };
  end

  // Every seed leads its window by the best hit of each crystal
  a_seed_leads :
  assert property (@(posedge i_clk) !started_r || !seed_valid
      || (seed_map & ~key_leads_r[SEED_DELAY-1]) == '0);

  a_window_seed :
  assert property (@(posedge i_clk) !started_r || !side_valid[2]
      || (window_seed & ~key_leads_r[0]) == '0);

  // Check the copy, released frames in order
  always_comb begin
    for (int entry = 0; entry < HISTORY_FRAMES - 1; entry++) begin
      step_ok[entry] = !copy_valid_r[entry+1] || (copy_frame_r[entry] != copy_frame_r[entry+1]
          && frame_t'(copy_frame_r[entry] - copy_frame_r[entry+1]) <= FRAME_W'(STEP_MAX));
    end
  end

  a_copy_order :
  assert property (@(posedge i_clk) !started_r || (step_ok == '1
      && (copy_valid_r & (copy_valid_r + 1'b1)) == '0));

  a_copy_last :
  assert property (@(posedge i_clk) !started_r || (released_r == copy_valid_r[0]
      && (!released_r || last_frame_r == copy_frame_r[0])));

  // Check that the unit history and window match the copy
  always_comb begin
    for (int slot = 0; slot < HISTORY_FRAMES; slot++) begin
      history_ok[slot] = 1'b1;
      if (slot < HISTORY_FRAMES - 1 && copy_valid_r[slot]
          && history_frame[slot] != copy_frame_r[slot]) begin
        history_ok[slot] = 1'b0;
      end
      for (int col = 0; col < COLS; col++) begin
        for (int row = 0; row < HALF_ROWS; row++) begin
          if (copy_valid_r[slot] && (history_bottom[slot][col*HALF_ROWS+row]
              != copy_energy_r[slot][col*ROWS+row] || history_top[slot][col*HALF_ROWS+row]
              != copy_energy_r[slot][col*ROWS+HALF_ROWS+row])) begin
            history_ok[slot] = 1'b0;
          end
        end
      end
    end
  end

  a_history :
  assert property (@(posedge i_clk) !started_r
      || (history_valid == copy_valid_r[HISTORY_FRAMES-2:0] && history_ok == '1));

  a_window :
  assert property (@(posedge i_clk) !started_r || hit_window == active_window_r);

  // Check the evaluation and the best hit of each crystal against the ranking
  a_release_gap :
  assert property (@(posedge i_clk) !started_r || !top_r || phase_r != rel_phase_r);

  a_eval_start :
  assert property (@(posedge i_clk) !started_r || (eval_top == (top_r && same_frame != '0)
      && !(eval_bottom && top_r)));

  a_eval_window :
  assert property (@(posedge i_clk) !started_r || !(eval_top || eval_bottom)
      || (eval_mask == in_window && eval_cand == same_frame));

  a_best :
  assert property (@(posedge i_clk) !started_r || !side_valid[1]
      || (best_energy == rank_energy_r[1] && best_slot == rank_slot_r[1]
      && best_cand == rank_cand_r[1]));

endmodule

bind tct_seed_check tct_seed_lead_check u_lead_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .started_r      (started_r),
    .i_rel_valid    (i_rel_valid),
    .phase_r        (phase_r),
    .rel_phase_r    (rel_phase_r),
    .rel_frame      (rel_frame),
    .rel_energy     (rel_energy),
    .released_r     (released_r),
    .last_frame_r   (last_frame_r),
    .active_window_r(active_window_r),
    .eval_window_r  (eval_window_r),
    .seed_valid     (seed_valid),
    .seed_map       (seed_map),
    .hit_window     (u_dut.hit_window_r),
    .history_top    (u_dut.u_history.top_r),
    .history_bottom (u_dut.u_history.bottom_r),
    .history_frame  (u_dut.u_history.slot_frame_r),
    .history_valid  (u_dut.u_history.slot_valid_r),
    .eval_top       (u_dut.eval_top_r),
    .eval_bottom    (u_dut.eval_bottom_r),
    .eval_mask      (u_dut.eval_mask_r),
    .eval_cand      (u_dut.eval_cand_r),
    .side_valid     (u_dut.side_valid_r),
    .window_seed    (u_dut.u_window.seed_r),
    .best_energy    (u_dut.best_energy),
    .best_slot      (u_dut.best_slot),
    .best_cand      (u_dut.best_cand)
);

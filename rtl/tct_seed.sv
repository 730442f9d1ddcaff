// Cluster seed finder

module tct_seed
  import tct_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_history_rst_n,
    input  logic                        i_phase,
    input  logic                        i_rel_valid,
    input  frame_t                      i_rel_frame,
    input  energy_t    [ NUM_XTALS-1:0] i_rel_energy,
    input  logic                        i_rel_err,
    // verilator lint_off UNUSEDSIGNAL
    // The seed finder reads only the cluster fields of the shared configuration.
    input  cfg_t                        i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        i_commit_pending,
    input  frame_t                      i_commit_frame,
    output logic                        o_valid,
    output frame_t                      o_frame,
    output logic                        o_top,
    output logic       [HALF_XTALS-1:0] o_seed,
    output seed_data_t [HALF_XTALS-1:0] o_data,
    output logic                        o_err
);

  localparam int SLOT_W = $clog2(HISTORY_FRAMES);
  localparam int STAGES = 4;
  localparam int THRESHOLD_STAGES = 2;
  localparam energy_t SEED_THRESHOLD_RESET = E_W'(100);
  localparam logic [K_W-1:0] HIT_WINDOW_RESET = K_W'(4);

  energy_t threshold_r;
  logic [K_W-1:0] hit_window_r;
  frame_t candidate_frame;
  frame_t since_commit;
  logic commit_now;
  energy_t threshold_sel;
  logic [K_W-1:0] hit_window_sel;
  frame_t window_k;

  energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0] half_energy;
  frame_t [HISTORY_FRAMES-1:0] slot_frame;
  logic [HISTORY_FRAMES-1:0] slot_valid;
  logic [HISTORY_FRAMES-1:0] slot_err;
  frame_t [HISTORY_FRAMES-1:0] slot_age;

  logic [HISTORY_FRAMES-1:0] mask_nxt;
  logic [HISTORY_FRAMES-1:0] cand_nxt;
  logic eval_top_r;
  logic eval_bottom_r;
  frame_t eval_frame_r;
  logic eval_err_r;
  energy_t eval_threshold_r;
  logic [HISTORY_FRAMES-1:0] eval_mask_r;
  logic [HISTORY_FRAMES-1:0] eval_cand_r;

  logic [STAGES-1:0] side_valid_r;
  logic [STAGES-1:0] side_top_r;
  frame_t [STAGES-1:0] side_frame_r;
  logic [STAGES-1:0] side_err_r;
  energy_t [THRESHOLD_STAGES-1:0] side_threshold_r;

  energy_t [HALF_XTALS-1:0] best_energy;
  logic [HALF_XTALS-1:0][SLOT_W-1:0] best_slot;
  logic [HALF_XTALS-1:0] best_cand;

  // Switch configuration at the evaluation of the commit frame
  // A lowered alignment delay can skip the release that evaluates frame C, so every evaluation at
  // or after C copies the shadow while the commit is pending. The shadow is stable by then.
  assign candidate_frame = i_rel_frame - FRAME_W'(EVAL_OFFSET);
  assign since_commit = candidate_frame - i_commit_frame;
  assign commit_now = i_rel_valid && i_commit_pending && !since_commit[FRAME_W-1];
  assign threshold_sel = commit_now ? i_cfg.cluster.seed_threshold : threshold_r;
  assign hit_window_sel = commit_now ? i_cfg.cluster.hit_window : hit_window_r;
  assign window_k = (hit_window_sel > K_W'(K_MAX)) ? FRAME_W'(K_MAX) : FRAME_W'(hit_window_sel);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r  <= SEED_THRESHOLD_RESET;
      hit_window_r <= HIT_WINDOW_RESET;
    end else if (commit_now) begin
      threshold_r  <= i_cfg.cluster.seed_threshold;
      hit_window_r <= i_cfg.cluster.hit_window;
    end
  end

  // Keep the hit history
  tct_seed_history u_history (
      .i_clk       (i_clk),
      .i_rst_n     (i_history_rst_n),
      .i_rel_valid (i_rel_valid),
      .i_rel_frame (i_rel_frame),
      .i_rel_energy(i_rel_energy),
      .i_rel_err   (i_rel_err),
      .i_top       (eval_top_r),
      .o_energy    (half_energy),
      .o_slot_frame(slot_frame),
      .o_slot_valid(slot_valid),
      .o_slot_err  (slot_err)
  );

  // Place the window on the history as it stands after this release
  // Slots hold released frames only, so after a skipped release a slot can hold an older frame
  // than its number suggests. Each slot is therefore placed by its frame, not by its number.
  for (genvar slot = 0; slot < HISTORY_FRAMES; slot++) begin : g_place
    assign slot_age[slot] = i_rel_frame - slot_frame[slot];
    assign mask_nxt[slot] = slot_valid[slot]
        && (slot_age[slot] <= FRAME_W'(EVAL_OFFSET) + window_k)
        && (slot_age[slot] + window_k >= FRAME_W'(EVAL_OFFSET));
    assign cand_nxt[slot] = slot_valid[slot] && (slot_age[slot] == FRAME_W'(EVAL_OFFSET));
  end

  // Capture the evaluation of candidate frame t
  // Only a released candidate frame is evaluated, so frames before the first release and frames
  // skipped by a lower ALIGN_DELAY produce no output at all.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eval_top_r <= 1'b0;
      eval_bottom_r <= 1'b0;
      eval_frame_r <= '0;
      eval_err_r <= 1'b0;
      eval_threshold_r <= SEED_THRESHOLD_RESET;
      eval_mask_r <= '0;
      eval_cand_r <= '0;
    end else begin
      eval_top_r <= i_rel_valid && (|cand_nxt);
      eval_bottom_r <= eval_top_r;
      if (i_rel_valid) begin
        eval_frame_r <= candidate_frame;
        eval_err_r <= |(mask_nxt & slot_err);
        eval_threshold_r <= threshold_sel;
        eval_mask_r <= mask_nxt;
        eval_cand_r <= cand_nxt;
      end
    end
  end

  // Find the best hit per crystal
  for (genvar pos = 0; pos < HALF_XTALS; pos++) begin : g_time
    energy_t [HISTORY_FRAMES-1:0] slot_energy;

    for (genvar slot = 0; slot < HISTORY_FRAMES; slot++) begin : g_slot
      assign slot_energy[slot] = half_energy[slot][pos];
    end

    tct_seed_time u_time (
        .i_clk   (i_clk),
        .i_energy(slot_energy),
        .i_mask  (eval_mask_r),
        .i_cand  (eval_cand_r),
        .o_energy(best_energy[pos]),
        .o_slot  (best_slot[pos]),
        .o_cand  (best_cand[pos])
    );
  end

  // Find seeds and window sums
  tct_seed_window u_window (
      .i_clk      (i_clk),
      .i_energy   (best_energy),
      .i_slot     (best_slot),
      .i_cand     (best_cand),
      .i_threshold(side_threshold_r[THRESHOLD_STAGES-1]),
      .o_seed     (o_seed),
      .o_data     (o_data)
  );

  // Carry frame details beside the datapath
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= '0;
      side_top_r <= '0;
      side_frame_r <= '0;
      side_err_r <= '0;
      side_threshold_r <= '0;
    end else begin
      side_valid_r <= {side_valid_r[STAGES-2:0], eval_top_r || eval_bottom_r};
      side_top_r <= {side_top_r[STAGES-2:0], eval_top_r};
      side_frame_r <= {side_frame_r[STAGES-2:0], eval_frame_r};
      side_err_r <= {side_err_r[STAGES-2:0], eval_err_r};
      side_threshold_r <= {side_threshold_r[THRESHOLD_STAGES-2:0], eval_threshold_r};
    end
  end

  assign o_valid = side_valid_r[STAGES-1];
  assign o_top   = side_top_r[STAGES-1];
  assign o_frame = side_frame_r[STAGES-1];
  assign o_err   = side_err_r[STAGES-1];

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The history is in reset with the unit
  a_history_reset :
  assert property (disable iff (1'b0) i_history_rst_n == i_rst_n);

  logic [HALF_XTALS-1:0] seed_conflict;
  logic [HALF_XTALS-1:0] seed_empty;
  logic [HALF_XTALS-1:0] seed_after_seed;
  logic release_seen_r;
  logic release_phase_r;
  logic [K_W-1:0] check_k_r;
  logic [STAGES-1:0][K_W-1:0] side_k_r;
  logic [1:0] last_seen_r;
  frame_t [1:0] last_frame_r;
  logic [1:0][K_W-1:0] last_k_r;
  logic [1:0][HALF_XTALS-1:0] last_seed_r;
  logic last_adjacent;

  // Find seeds that share a window
  for (genvar col = 0; col < COLS; col++) begin : g_check_col
    for (genvar row = 0; row < HALF_ROWS; row++) begin : g_check_row
      localparam int POS = col * HALF_ROWS + row;
      logic [3:0] ahead;

      if (row + 1 < HALF_ROWS) begin : g_up
        assign ahead[0] = o_seed[POS+1];
      end else begin : g_up_edge
        assign ahead[0] = 1'b0;
      end

      for (genvar step = 0; step < 3; step++) begin : g_next
        localparam int NEXT_ROW = row + step - 1;
        if (col + 1 < COLS && NEXT_ROW >= 0 && NEXT_ROW < HALF_ROWS) begin : g_inside
          assign ahead[1+step] = o_seed[(col+1)*HALF_ROWS+NEXT_ROW];
        end else begin : g_edge
          assign ahead[1+step] = 1'b0;
        end
      end

      logic [8:0] previous;

      for (genvar dc = 0; dc < 3; dc++) begin : g_previous_col
        for (genvar dr = 0; dr < 3; dr++) begin : g_previous_row
          if (col + dc >= 1 && col + dc <= COLS && row + dr >= 1 && row + dr <= HALF_ROWS)
          begin : g_inside
            assign previous[dc*3+dr] = last_seed_r[o_top][(col+dc-1)*HALF_ROWS+row+dr-1];
          end else begin : g_edge
            assign previous[dc*3+dr] = 1'b0;
          end
        end
      end

      assign seed_conflict[POS] = o_seed[POS] && (ahead != '0);
      assign seed_after_seed[POS] = o_seed[POS] && (previous != '0);
      assign seed_empty[POS] = o_seed[POS] && (o_data[POS].nhits == '0);
    end
  end

  // Track the release phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_seen_r  <= 1'b0;
      release_phase_r <= 1'b0;
    end else if (i_rel_valid) begin
      release_seen_r  <= 1'b1;
      release_phase_r <= i_phase;
    end
  end

  // Keep the previous frame of each half
  always_ff @(posedge i_clk) begin
    if (i_rel_valid) begin
      check_k_r <= window_k[K_W-1:0];
    end
    side_k_r <= {side_k_r[STAGES-2:0], check_k_r};
    if (!i_rst_n) begin
      last_seen_r <= '0;
    end else if (o_valid) begin
      last_seen_r[o_top] <= 1'b1;
      last_frame_r[o_top] <= o_frame;
      last_k_r[o_top] <= side_k_r[STAGES-1];
      last_seed_r[o_top] <= o_seed;
    end
  end

  assign last_adjacent = o_valid && last_seen_r[o_top] && (o_frame == last_frame_r[o_top] + 1'b1)
      && (side_k_r[STAGES-1] == last_k_r[o_top]) && (side_k_r[STAGES-1] != '0);

  // Releases keep one phase and leave a cycle free for the bottom half
  a_release_phase :
  assert property (i_rel_valid && release_seen_r |-> i_phase == release_phase_r);

  a_release_spacing :
  assert property (i_rel_valid |=> !i_rel_valid);

  // Halves leave in pairs, top first
  a_top_then_bottom :
  assert property (o_valid && o_top |=> o_valid && !o_top && $stable(o_frame));

  a_bottom_after_top :
  assert property (o_valid && !o_top |-> $past(o_valid && o_top));

  // Check seed invariants
  a_seeds_apart :
  assert property (o_valid |-> seed_conflict == '0);

  a_seed_has_hit :
  assert property (o_valid |-> seed_empty == '0);

  // Seeds one frame apart lie inside each other's time window when K is 1 or more
  a_seeds_apart_in_time :
  assert property (last_adjacent |-> seed_after_seed == '0);

  a_candidate_once :
  assert property (eval_top_r |-> $countones(eval_cand_r) <= 1);
`endif

endmodule

// Seed separation proof harness

module tct_seed_check
  import tct_pkg::*;
  import tct_seed_proof_pkg::*;
#(
    parameter int LEVEL_W = 2
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_rel_phase,
    input logic                                 i_rel_valid,
    input logic    [          6:0]              i_rel_step,
    input logic    [NUM_XTALS-1:0][LEVEL_W-1:0] i_rel_level,
    input logic                                 i_rel_err,
    input frame_t                               i_first_frame,
    input logic                                 i_commit_request,
    input energy_t                              i_threshold,
    input logic    [      K_W-1:0]              i_hit_window
);

  localparam int STEP_MAX = ALIGN_DELAY_MAX - ALIGN_DELAY_MIN + 1;
  localparam int KEEP = K_MAX;
  localparam int FRAME_WINDOW_W = K_W + 1;

  logic                                                        started_r = 1'b0;
  logic                                                        phase_r;
  logic                                                        rel_phase_r;
  logic                                                        released_r;
  frame_t                                                      rel_frame;
  frame_t                                                      last_frame_r;
  logic                                                        pending_r;
  frame_t                                                      commit_frame_r;
  cfg_t                                                        cfg;
  energy_t                                                     cfg_threshold_r;
  logic       [       K_W-1:0]                                 cfg_window_r;
  logic       [       K_W-1:0]                                 active_window_r;
  logic       [       K_W-1:0]                                 eval_window;
  logic       [       K_W-1:0]                                 eval_window_r;
  logic       [           5:0][       K_W-1:0]                 window_pipe_r;
  frame_t                                                      candidate;
  frame_t                                                      since_commit;
  frame_t                                                      since_hold;
  frame_t                                                      since_kept;

  logic                                                        seed_valid;
  frame_t                                                      seed_frame;
  logic                                                        seed_top;
  logic       [HALF_XTALS-1:0]                                 seed_map;
  seed_data_t [HALF_XTALS-1:0]                                 seed_data;
  logic                                                        seed_err;

  logic       [           1:0][      KEEP-1:0]                 kept_valid_r;
  frame_t     [           1:0][      KEEP-1:0]                 kept_frame_r;
  logic       [           1:0][      KEEP-1:0][       K_W-1:0] kept_window_r;
  logic       [           1:0][      KEEP-1:0][HALF_XTALS-1:0] kept_seed_r;
  logic       [       K_W-1:0]                                 out_window;
  logic       [        KEEP:0]                                 clash;
  energy_t    [ NUM_XTALS-1:0]                                 rel_energy;
  logic       [      KEEP-1:0][HALF_XTALS-1:0]                 near;

  tct_seed u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_history_rst_n (i_rst_n),
      .i_phase         (phase_r),
      .i_rel_valid     (i_rel_valid),
      .i_rel_frame     (rel_frame),
      .i_rel_energy    (rel_energy),
      .i_rel_err       (i_rel_err),
      .i_cfg           (cfg),
      .i_commit_pending(pending_r),
      .i_commit_frame  (commit_frame_r),
      .o_valid         (seed_valid),
      .o_frame         (seed_frame),
      .o_top           (seed_top),
      .o_seed          (seed_map),
      .o_data          (seed_data),
      .o_err           (seed_err)
  );

  // Reset in the first cycle only
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r == i_rst_n);

  // Toggle the phase and keep releases on one of them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
      rel_phase_r <= i_rel_phase;
    end else begin
      phase_r <= !phase_r;
    end
  end

  assume property (@(posedge i_clk) !i_rel_valid || (i_rst_n && phase_r == rel_phase_r));

  // Drive energies in coarse steps, so that ties are frequent
  for (genvar xtal = 0; xtal < NUM_XTALS; xtal++) begin : g_energy
    assign rel_energy[xtal] = {i_rel_level[xtal], (E_W - LEVEL_W)'(0)};
  end

  // Release frames in order, skipping at most what a lowered alignment delay skips
  assume property (@(posedge i_clk) !i_rel_valid || !released_r
      || (i_rel_step != '0 && i_rel_step <= 7'(STEP_MAX)));

  assign rel_frame = released_r ? last_frame_r + FRAME_W'(i_rel_step) : i_first_frame;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= 1'b0;
    end else if (i_rel_valid) begin
      released_r   <= 1'b1;
      last_frame_r <= rel_frame;
    end
  end

  // Commit as the register block does, 48 frames ahead, ending 32 frames after C
  always_comb begin
    cfg = '0;
    cfg.cluster.seed_threshold = cfg_threshold_r;
    cfg.cluster.hit_window = cfg_window_r;
  end

  assign since_hold = rel_frame - commit_frame_r - FRAME_W'(COMMIT_HOLD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (!pending_r && i_commit_request) begin
      pending_r <= 1'b1;
      commit_frame_r <= (released_r ? last_frame_r + FRAME_W'(1) : i_first_frame)
          + FRAME_W'(COMMIT_LEAD);
      cfg_threshold_r <= i_threshold;
      cfg_window_r <= i_hit_window;
    end else if (pending_r && i_rel_valid && !since_hold[FRAME_W-1]) begin
      pending_r <= 1'b0;
    end
  end

  // Follow the window of each evaluated frame
  assign candidate = rel_frame - FRAME_W'(EVAL_OFFSET);
  assign since_commit = candidate - commit_frame_r;
  assign eval_window = (pending_r && !since_commit[FRAME_W-1]) ? cfg_window_r : active_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_window_r <= K_W'(4);
    end else if (i_rel_valid) begin
      active_window_r <= eval_window;
    end
    if (i_rel_valid) begin
      eval_window_r <= (eval_window > K_W'(K_MAX)) ? K_W'(K_MAX) : eval_window;
    end
    window_pipe_r <= {window_pipe_r[4:0], eval_window_r};
  end

  // The top half leaves four cycles after the evaluation, the bottom half one cycle later
  assign out_window = seed_top ? window_pipe_r[3] : window_pipe_r[4];

  // Keep the last outputs of each half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_valid_r <= '0;
    end else if (seed_valid) begin
      kept_valid_r[seed_top]  <= {kept_valid_r[seed_top][KEEP-2:0], 1'b1};
      kept_frame_r[seed_top]  <= {kept_frame_r[seed_top][KEEP-2:0], seed_frame};
      kept_window_r[seed_top] <= {kept_window_r[seed_top][KEEP-2:0], out_window};
      kept_seed_r[seed_top]   <= {kept_seed_r[seed_top][KEEP-2:0], seed_map};
    end
  end

  // Find seeds inside another seed's window
  always_comb begin
    clash[KEEP] = 1'b0;
    for (int pos = 0; pos < HALF_XTALS; pos++) begin
      if (seed_map[pos] && ((spread(
              HALF_XTALS'(1) << pos
          ) & seed_map) != (HALF_XTALS'(1) << pos))) begin
        clash[KEEP] = 1'b1;
      end
    end
    for (int entry = 0; entry < KEEP; entry++) begin
      near[entry] = spread(kept_seed_r[seed_top][entry]) & seed_map;
      clash[entry] = kept_valid_r[seed_top][entry] && (near[entry] != '0)
          && (frame_t'(seed_frame - kept_frame_r[seed_top][entry]) <= FRAME_W'(out_window))
          && (frame_t'(seed_frame - kept_frame_r[seed_top][entry])
              <= FRAME_W'(kept_window_r[seed_top][entry]));
    end
  end

  assign since_kept = seed_frame - kept_frame_r[seed_top][0];

  // No seed lies in the space-time window of another seed
  a_apart :
  assert property (@(posedge i_clk) !started_r || !seed_valid || (clash == '0));

  // Seeds leave in frame order per half
  a_order :
  assert property (@(posedge i_clk) !started_r || !seed_valid || !kept_valid_r[seed_top][0]
      || (seed_frame != kept_frame_r[seed_top][0]
      && !since_kept[FRAME_W-1]));

endmodule

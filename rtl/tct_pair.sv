// Pair trigger

module tct_pair
  import tct_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  frame_t                       i_frame,
    input  logic                         i_top,
    input  logic      [MAX_CLUSTERS-1:0] i_cluster_valid,
    // Only a few fields of the clusters and their positions are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cluster_t  [MAX_CLUSTERS-1:0] i_cluster,
    input  position_t [MAX_CLUSTERS-1:0] i_position,
    // Every unit takes the whole configuration and reads only its own fields
    input  cfg_t                         i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_commit_pending,
    input  frame_t                       i_commit_frame,
    output logic                         o_valid,
    output frame_t                       o_frame,
    output logic      [   NUM_PAIRS-1:0] o_fire,
    output record_t   [   NUM_PAIRS-1:0] o_record
);

  localparam int ROWS_KEPT = K_MAX;
  localparam int GROUPS = K_MAX + 1;
  localparam int ENTRIES = GROUPS * MAX_CLUSTERS;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int BUFFER_ROW_W = $clog2(ROWS_KEPT);
  localparam int ANGLE_DIFF_W = ANGLE_W + 1;
  localparam int BOTTOM = 0;
  localparam int TOP = 1;
  localparam cfg_t CFG_RESET = cfg_reset();
  // The energy-distance bits of a half come out EDIST_LATENCY cycles after it arrives, and the
  // pairs take them in stage 4, so the half waits EDIST_WAIT cycles after stage 1.
  localparam int EDIST_LATENCY = 7;
  localparam int EDIST_WAIT = EDIST_LATENCY - 4;
  localparam int LATENCY = 5 + EDIST_WAIT;

  // Cluster fields that pairs read
  typedef struct packed {
    sum_t                      energy;
    logic signed [ANGLE_W-1:0] angle;
    logic                      align_err;
  } lane_t;

  // Bits per instance, index 0 under the frame's parameters and 1 under the pending ones
  typedef logic [NUM_PAIRS-1:0][1:0] instance_bits_t;

  typedef struct packed {
    logic   top;
    frame_t frame;
    logic   epoch;
  } half_t;

  // Cluster energy and hit-count cut
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic energy_cut(input cluster_t cluster, input cfg_pair_t cfg);
    return (cluster.energy >= cfg.emin) && (cluster.energy <= cfg.emax)
        && (cluster.nhits >= cfg.nmin);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit switch and configuration epoch
  logic                                                                  switched_r;
  logic                                                                  switch_now;
  logic                                                                  epoch_r;
  cfg_pair_t      [   NUM_PAIRS-1:0]                                     active_r;
  cfg_pair_t      [   NUM_PAIRS-1:0]                                     frame_cfg;
  half_t                                                                 in_half;

  // New half from its arrival until stage 1
  logic           [  EDIST_WAIT-1:0]                                     wait_valid_r;
  half_t          [  EDIST_WAIT-1:0]                                     wait_half_r;
  logic           [  EDIST_WAIT-1:0][MAX_CLUSTERS-1:0]                   wait_cluster_valid_r;
  lane_t          [  EDIST_WAIT-1:0][MAX_CLUSTERS-1:0]                   wait_lane_r;
  instance_bits_t [  EDIST_WAIT-1:0][MAX_CLUSTERS-1:0]                   wait_energy_r;
  cfg_pair_t      [  EDIST_WAIT-1:0][   NUM_PAIRS-1:0]                   wait_cfg_r;

  // Pipeline of the new half
  logic                                                                  s1_valid_r;
  logic                                                                  s2_valid_r;
  logic                                                                  s3_valid_r;
  logic                                                                  s4_valid_r;
  half_t                                                                 s1_half_r;
  half_t                                                                 s2_half_r;
  half_t                                                                 s3_half_r;
  logic                                                                  s4_top_r;
  frame_t                                                                s4_frame_r;
  logic           [MAX_CLUSTERS-1:0]                                     s1_cluster_valid_r;
  logic           [MAX_CLUSTERS-1:0]                                     s2_cluster_valid_r;
  logic           [MAX_CLUSTERS-1:0]                                     s3_cluster_valid_r;
  lane_t          [MAX_CLUSTERS-1:0]                                     s1_lane_r;
  lane_t          [MAX_CLUSTERS-1:0]                                     s2_lane_r;
  lane_t          [MAX_CLUSTERS-1:0]                                     s3_lane_r;
  instance_bits_t [MAX_CLUSTERS-1:0]                                     s1_energy_r;
  instance_bits_t [MAX_CLUSTERS-1:0]                                     s2_energy_r;
  instance_bits_t [MAX_CLUSTERS-1:0]                                     s3_energy_r;
  cfg_pair_t      [   NUM_PAIRS-1:0]                                     s1_cfg_r;
  cfg_pair_t      [   NUM_PAIRS-1:0]                                     s2_cfg_r;

  // Window buffers, one row per frame modulo 4 and half
  logic           [             1:0][   ROWS_KEPT-1:0]                   row_valid_r;
  frame_t         [             1:0][   ROWS_KEPT-1:0]                   row_frame_r;
  logic           [             1:0][   ROWS_KEPT-1:0]                   row_epoch_r;
  logic           [             1:0][   ROWS_KEPT-1:0][MAX_CLUSTERS-1:0] slot_valid_r;
  lane_t          [             1:0][   ROWS_KEPT-1:0][MAX_CLUSTERS-1:0] slot_lane_r;
  instance_bits_t [             1:0][   ROWS_KEPT-1:0][MAX_CLUSTERS-1:0] slot_energy_r;
  instance_bits_t [             1:0][   ROWS_KEPT-1:0][MAX_CLUSTERS-1:0] slot_edist_r;

  // Pair arithmetic
  logic           [MAX_CLUSTERS-1:0][     ENTRIES-1:0]                   s2_pair_valid_r;
  logic           [MAX_CLUSTERS-1:0][     ENTRIES-1:0][  PAIR_SUM_W-1:0] s2_sum_r;
  sum_t           [MAX_CLUSTERS-1:0][     ENTRIES-1:0]                   s2_diff_r;
  logic           [MAX_CLUSTERS-1:0][     ENTRIES-1:0][     ANGLE_W-1:0] s2_angle_diff_r;
  logic           [MAX_CLUSTERS-1:0][     ENTRIES-1:0]                   s2_low_new_r;
  logic           [MAX_CLUSTERS-1:0][     ENTRIES-1:0]                   s3_low_new_r;
  logic           [MAX_CLUSTERS-1:0][     ENTRIES-1:0]                   s3_pair_align_r;
  logic           [     ENTRIES-1:0]                                     s3_use_next_r;
  logic           [      GROUPS-1:0]                                     s3_forward_r;

  // Entry views per stage
  logic           [     ENTRIES-1:0]                                     entry_valid;
  lane_t          [     ENTRIES-1:0]                                     entry_lane;
  logic           [     ENTRIES-1:0]                                     entry_use_next;
  logic           [     ENTRIES-1:0]                                     entry_align;
  logic           [   NUM_PAIRS-1:0][     ENTRIES-1:0]                   entry_energy;
  logic           [   NUM_PAIRS-1:0][     ENTRIES-1:0]                   entry_edist;

  // Energy-distance bits
  logic           [MAX_CLUSTERS-1:0][       SXY_W-1:0]                   position_sx;
  logic           [MAX_CLUSTERS-1:0][       SXY_W-1:0]                   position_sy;
  sum_t           [MAX_CLUSTERS-1:0]                                     cluster_energy;
  logic           [   NUM_PAIRS-1:0][             1:0][   EDIST_F_W-1:0] edist_factor;
  sum_t           [   NUM_PAIRS-1:0][             1:0]                   edist_threshold;
  instance_bits_t [MAX_CLUSTERS-1:0]                                     edist;

  logic           [   NUM_PAIRS-1:0]                                     judge_fire;
  record_t        [   NUM_PAIRS-1:0]                                     judge_record;

  // Switch at the top half of the first frame at or after C
  assign switch_now = i_valid && i_top && i_commit_pending && !switched_r && frame_reached(
      i_frame, i_commit_frame
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switched_r <= 1'b0;
      epoch_r    <= 1'b0;
      active_r   <= CFG_RESET.pair;
    end else begin
      if (!i_commit_pending) begin
        switched_r <= 1'b0;
      end else begin
        switched_r <= switched_r || switch_now;
      end
      if (switch_now) begin
        epoch_r  <= !epoch_r;
        active_r <= i_cfg.pair;
      end
    end
  end

  assign frame_cfg = switch_now ? i_cfg.pair : active_r;

  always_comb begin
    in_half.top   = i_top;
    in_half.frame = i_frame;
    in_half.epoch = switch_now ? !epoch_r : epoch_r;
  end

  // Register the half and cut every cluster under both parameter sets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= '0;
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      s3_valid_r   <= 1'b0;
      s4_valid_r   <= 1'b0;
    end else begin
      wait_valid_r <= {wait_valid_r[EDIST_WAIT-2:0], i_valid};
      s1_valid_r   <= wait_valid_r[EDIST_WAIT-1];
      s2_valid_r   <= s1_valid_r;
      s3_valid_r   <= s2_valid_r;
      s4_valid_r   <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wait_half_r[0] <= in_half;
    wait_cluster_valid_r[0] <= i_cluster_valid;
    wait_cfg_r[0] <= frame_cfg;
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      wait_lane_r[0][lane].energy    <= i_cluster[lane].energy;
      wait_lane_r[0][lane].angle     <= i_position[lane].angle;
      wait_lane_r[0][lane].align_err <= i_cluster[lane].align_err;
      for (int inst = 0; inst < NUM_PAIRS; inst++) begin
        wait_energy_r[0][lane][inst][0] <= energy_cut(i_cluster[lane], frame_cfg[inst]);
        wait_energy_r[0][lane][inst][1] <= energy_cut(i_cluster[lane], i_cfg.pair[inst]);
      end
    end
    for (int step = 1; step < EDIST_WAIT; step++) begin
      wait_half_r[step]          <= wait_half_r[step-1];
      wait_cluster_valid_r[step] <= wait_cluster_valid_r[step-1];
      wait_lane_r[step]          <= wait_lane_r[step-1];
      wait_energy_r[step]        <= wait_energy_r[step-1];
      wait_cfg_r[step]           <= wait_cfg_r[step-1];
    end
  end

  // Stage 1, the half three cycles before its energy-distance bits are ready
  always_ff @(posedge i_clk) begin
    s1_half_r          <= wait_half_r[EDIST_WAIT-1];
    s1_cluster_valid_r <= wait_cluster_valid_r[EDIST_WAIT-1];
    s1_lane_r          <= wait_lane_r[EDIST_WAIT-1];
    s1_energy_r        <= wait_energy_r[EDIST_WAIT-1];
    s1_cfg_r           <= wait_cfg_r[EDIST_WAIT-1];
  end

  // Carry the new half down the pipeline
  always_ff @(posedge i_clk) begin
    s2_half_r          <= s1_half_r;
    s3_half_r          <= s2_half_r;
    s4_top_r           <= s3_half_r.top;
    s4_frame_r         <= s3_half_r.frame;
    s2_cluster_valid_r <= s1_cluster_valid_r;
    s3_cluster_valid_r <= s2_cluster_valid_r;
    s2_lane_r          <= s1_lane_r;
    s3_lane_r          <= s2_lane_r;
    s2_energy_r        <= s1_energy_r;
    s3_energy_r        <= s2_energy_r;
    s2_cfg_r           <= s1_cfg_r;
  end

  // Energy-distance bits, ready EDIST_LATENCY cycles after the half arrives
  always_comb begin
    for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
      position_sx[lane]    = i_position[lane].sx;
      position_sy[lane]    = i_position[lane].sy;
      cluster_energy[lane] = i_cluster[lane].energy;
    end
    for (int inst = 0; inst < NUM_PAIRS; inst++) begin
      edist_factor[inst][0]    = active_r[inst].edist_f;
      edist_factor[inst][1]    = i_cfg.pair[inst].edist_f;
      edist_threshold[inst][0] = active_r[inst].edist_threshold;
      edist_threshold[inst][1] = i_cfg.pair[inst].edist_threshold;
    end
  end

  tct_pair_edist u_edist (
      .i_clk        (i_clk),
      .i_energy     (cluster_energy),
      .i_sx         (position_sx),
      .i_sy         (position_sy),
      .i_factor     (edist_factor),
      .i_threshold  (edist_threshold),
      .i_use_pending(switch_now),
      .o_pass       (edist)
  );

  // Write the bottom half's clusters in stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
    end else begin
      if (s1_valid_r && !s1_half_r.top) begin
        row_valid_r[BOTTOM][s1_half_r.frame[BUFFER_ROW_W-1:0]] <= 1'b1;
      end
      if (s3_valid_r && s3_half_r.top) begin
        row_valid_r[TOP][s3_half_r.frame[BUFFER_ROW_W-1:0]] <= 1'b1;
      end
    end
  end

  // The top half is written three cycles late, because the bottom half of its own
  // frame still pairs with the row that it replaces.
  always_ff @(posedge i_clk) begin
    if (s1_valid_r && !s1_half_r.top) begin
      row_frame_r[BOTTOM][s1_half_r.frame[BUFFER_ROW_W-1:0]]   <= s1_half_r.frame;
      row_epoch_r[BOTTOM][s1_half_r.frame[BUFFER_ROW_W-1:0]]   <= s1_half_r.epoch;
      slot_valid_r[BOTTOM][s1_half_r.frame[BUFFER_ROW_W-1:0]]  <= s1_cluster_valid_r;
      slot_lane_r[BOTTOM][s1_half_r.frame[BUFFER_ROW_W-1:0]]   <= s1_lane_r;
      slot_energy_r[BOTTOM][s1_half_r.frame[BUFFER_ROW_W-1:0]] <= s1_energy_r;
    end
    if (s3_valid_r && s3_half_r.top) begin
      row_frame_r[TOP][s3_half_r.frame[BUFFER_ROW_W-1:0]]   <= s3_half_r.frame;
      row_epoch_r[TOP][s3_half_r.frame[BUFFER_ROW_W-1:0]]   <= s3_half_r.epoch;
      slot_valid_r[TOP][s3_half_r.frame[BUFFER_ROW_W-1:0]]  <= s3_cluster_valid_r;
      slot_lane_r[TOP][s3_half_r.frame[BUFFER_ROW_W-1:0]]   <= s3_lane_r;
      slot_energy_r[TOP][s3_half_r.frame[BUFFER_ROW_W-1:0]] <= s3_energy_r;
    end
    if (s4_valid_r) begin
      slot_edist_r[s4_top_r][s4_frame_r[BUFFER_ROW_W-1:0]] <= edist;
    end
  end

  // Stage 2, entries of the opposite half, nearest frame first
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        logic   [     ENTRY_W-1:0] k;
        frame_t                    frame;
        logic   [BUFFER_ROW_W-1:0] row;
        k     = ENTRY_W'(group * MAX_CLUSTERS + slot);
        frame = s1_half_r.frame - FRAME_W'(group);
        row   = frame[BUFFER_ROW_W-1:0];
        if (group == 0) begin
          // Same-frame pairs take the top half one stage ahead
          entry_valid[k] = !s1_half_r.top && s2_valid_r && s2_half_r.top
            && (s2_half_r.frame == s1_half_r.frame) && s2_cluster_valid_r[slot];
          entry_lane[k] = s2_lane_r[slot];
        end else begin
          entry_valid[k] = row_valid_r[!s1_half_r.top][row]
            && (row_frame_r[!s1_half_r.top][row] == frame)
            && slot_valid_r[!s1_half_r.top][row][slot];
          entry_lane[k] = slot_lane_r[!s1_half_r.top][row][slot];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < MAX_CLUSTERS; j++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        sum_t                           new_energy;
        sum_t                           old_energy;
        logic signed [ANGLE_DIFF_W-1:0] angle_diff;
        logic signed [ANGLE_DIFF_W-1:0] angle_diff_back;
        new_energy = s1_lane_r[j].energy;
        old_energy = entry_lane[k].energy;
        // Subtract both ways at once, so that no negation follows the subtraction
        angle_diff = ANGLE_DIFF_W'(s1_lane_r[j].angle) - ANGLE_DIFF_W'(entry_lane[k].angle);
        angle_diff_back = ANGLE_DIFF_W'(entry_lane[k].angle) - ANGLE_DIFF_W'(s1_lane_r[j].angle);
        s2_pair_valid_r[j][k] <= s1_cluster_valid_r[j] && entry_valid[k];
        s2_sum_r[j][k] <= PAIR_SUM_W'(new_energy) + PAIR_SUM_W'(old_energy);
        s2_diff_r[j][k] <= (new_energy >= old_energy) ? new_energy - old_energy
            : old_energy - new_energy;
        s2_angle_diff_r[j][k] <= ANGLE_W'(angle_diff[ANGLE_DIFF_W-1] ? angle_diff_back
            : angle_diff);
        // The top cluster counts as the lower one on equal energy
        s2_low_new_r[j][k] <= s1_half_r.top ? (new_energy <= old_energy)
            : (new_energy < old_energy);
      end
    end
  end

  // Stage 3, entry cuts under the parameters of the new frame
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        logic [ENTRY_W-1:0] k;
        logic [BUFFER_ROW_W-1:0] row;
        k   = ENTRY_W'(group * MAX_CLUSTERS + slot);
        row = s2_half_r.frame[BUFFER_ROW_W-1:0] - BUFFER_ROW_W'(group);
        if (group == 0) begin
          entry_use_next[k] = 1'b0;
          entry_align[k]    = s3_lane_r[slot].align_err;
          for (int inst = 0; inst < NUM_PAIRS; inst++) begin
            entry_energy[inst][k] = s3_energy_r[slot][inst][0];
          end
        end else begin
          entry_use_next[k] = row_epoch_r[!s2_half_r.top][row] != s2_half_r.epoch;
          entry_align[k]    = slot_lane_r[!s2_half_r.top][row][slot].align_err;
          for (int inst = 0; inst < NUM_PAIRS; inst++) begin
            entry_energy[inst][k] =
              slot_energy_r[!s2_half_r.top][row][slot][inst][entry_use_next[k]];
          end
        end
      end
    end
  end

  // The previous half's energy-distance bits leave the pipeline in stage 4 and are
  // not yet in the buffer, so its entries take them from the pipeline.
  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      s3_forward_r[group] <= (group == 0) || (s3_valid_r && (s3_half_r.top != s2_half_r.top)
          && (s3_half_r.frame == s2_half_r.frame - FRAME_W'(group)));
    end
  end

  always_ff @(posedge i_clk) begin
    s3_low_new_r  <= s2_low_new_r;
    s3_use_next_r <= entry_use_next;
    for (int j = 0; j < MAX_CLUSTERS; j++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        s3_pair_align_r[j][k] <= s2_lane_r[j].align_err || entry_align[k];
      end
    end
  end

  // Stage 4, entry energy-distance bits
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        logic           [     ENTRY_W-1:0] k;
        logic           [BUFFER_ROW_W-1:0] row;
        instance_bits_t                    bits;
        k   = ENTRY_W'(group * MAX_CLUSTERS + slot);
        row = s3_half_r.frame[BUFFER_ROW_W-1:0] - BUFFER_ROW_W'(group);
        if (s3_forward_r[group]) begin
          bits = edist[slot];
        end else begin
          bits = slot_edist_r[!s3_half_r.top][row][slot];
        end
        for (int inst = 0; inst < NUM_PAIRS; inst++) begin
          entry_edist[inst][k] = bits[inst][s3_use_next_r[k]];
        end
      end
    end
  end

  // Instances
  for (genvar inst = 0; inst < NUM_PAIRS; inst++) begin : g_instance
    logic [MAX_CLUSTERS-1:0] new_energy;
    logic [MAX_CLUSTERS-1:0] new_edist;

    always_comb begin
      for (int lane = 0; lane < MAX_CLUSTERS; lane++) begin
        new_energy[lane] = s2_energy_r[lane][inst][0];
        new_edist[lane]  = edist[lane][inst][0];
      end
    end

    tct_pair_judge #(
        .INSTANCE(inst),
        .ENTRIES (ENTRIES)
    ) u_judge (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_valid       (s2_valid_r),
        .i_top         (s2_half_r.top),
        .i_frame       (s2_half_r.frame),
        .i_cfg         (s2_cfg_r[inst]),
        .i_pair_valid  (s2_pair_valid_r),
        .i_sum         (s2_sum_r),
        .i_diff        (s2_diff_r),
        .i_angle_diff  (s2_angle_diff_r),
        .i_new_energy  (new_energy),
        .i_entry_energy(entry_energy[inst]),
        .i_low_new     (s3_low_new_r),
        .i_pair_align  (s3_pair_align_r),
        .i_entry_edist (entry_edist[inst]),
        .i_new_edist   (new_edist),
        .o_fire        (judge_fire[inst]),
        .o_record      (judge_record[inst])
    );
  end

  // Output, one decision per frame after its bottom half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s4_valid_r && !s4_top_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_frame <= s4_frame_r;
  end

  assign o_fire   = judge_fire;
  assign o_record = judge_record;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Track which buffered halves were formed while a commit was pending, because
  // only those carry valid pending-parameter bits
  logic [  EDIST_WAIT-1:0]                wait_pending;
  logic                                   s1_pending;
  logic                                   s2_pending;
  logic                                   s3_pending;
  logic [             1:0][ROWS_KEPT-1:0] row_pending;
  logic [MAX_CLUSTERS-1:0][  ENTRIES-1:0] uses_pending;

  always_ff @(posedge i_clk) begin
    wait_pending <= {wait_pending[EDIST_WAIT-2:0], i_commit_pending};
    s1_pending   <= wait_pending[EDIST_WAIT-1];
    s2_pending   <= s1_pending;
    s3_pending   <= s2_pending;
    if (s1_valid_r && !s1_half_r.top) begin
      row_pending[BOTTOM][s1_half_r.frame[BUFFER_ROW_W-1:0]] <= s1_pending;
    end
    if (s3_valid_r && s3_half_r.top) begin
      row_pending[TOP][s3_half_r.frame[BUFFER_ROW_W-1:0]] <= s3_pending;
    end
  end

  always_comb begin
    for (int j = 0; j < MAX_CLUSTERS; j++) begin
      for (int group = 1; group < GROUPS; group++) begin
        for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
          logic [BUFFER_ROW_W-1:0] row;
          row = s2_half_r.frame[BUFFER_ROW_W-1:0] - BUFFER_ROW_W'(group);
          uses_pending[j][group*MAX_CLUSTERS+slot] = s2_valid_r
              && s2_pair_valid_r[j][group*MAX_CLUSTERS+slot]
              && entry_use_next[group*MAX_CLUSTERS+slot]
              && !row_pending[!s2_half_r.top][row];
        end
      end
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        uses_pending[j][slot] = 1'b0;
      end
    end
  end

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The commit lead must let every cluster of C-4 to C-1 see the pending parameters
  a_pending_bits_formed :
  assert property (uses_pending == '0);

  a_bottom_follows_top :
  assert property (i_valid && i_top |=> i_valid && !i_top && (i_frame == $past(i_frame)));

  a_top_precedes_bottom :
  assert property (i_valid && !i_top |-> $past(i_valid && i_top));

  a_one_frame_per_two_cycles :
  assert property (i_valid && i_top |=> !(i_valid && i_top));

  for (genvar lane = 0; lane < MAX_CLUSTERS; lane++) begin : g_lane_check
    a_frame_matches :
    assert property (i_valid && i_cluster_valid[lane] |-> (i_cluster[lane].frame == i_frame)
                     && (i_cluster[lane].top == i_top));
  end

  for (genvar half = 0; half < 2; half++) begin : g_half_check
    for (genvar row = 0; row < ROWS_KEPT; row++) begin : g_row_check
      a_row_holds_its_frame :
      assert property (row_valid_r[half][row] |->
          (row_frame_r[half][row][BUFFER_ROW_W-1:0] == BUFFER_ROW_W'(row)));
    end
  end

  a_fixed_latency :
  assert property (i_valid && !i_top |-> ##LATENCY o_valid && (o_frame == $past(i_frame, LATENCY)));

  for (genvar inst = 0; inst < NUM_PAIRS; inst++) begin : g_instance_check
    a_fire_valid :
    assert property (o_fire[inst] |-> o_valid);
  end
`endif

endmodule

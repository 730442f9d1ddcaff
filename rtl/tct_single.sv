// Singles trigger

module tct_single
  import tct_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  frame_t                         i_frame,
    input  logic                           i_top,
    input  logic        [MAX_CLUSTERS-1:0] i_cluster_valid,
    input  cluster_t    [MAX_CLUSTERS-1:0] i_cluster,
    input  hodo_flags_t [MAX_CLUSTERS-1:0] i_hodo,
    // Every unit takes the whole configuration and reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                           i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_commit_pending,
    input  frame_t                         i_commit_frame,
    output logic                           o_valid,
    output frame_t                         o_frame,
    output logic                           o_top,
    output logic        [ NUM_SINGLES-1:0] o_fire,
    output record_t     [ NUM_SINGLES-1:0] o_record
);

  localparam int THRESH_W = SUM_W + 1;
  localparam int SLOT_W = $clog2(MAX_CLUSTERS);
  localparam int INSTANCE_W = 3;

  // Active fields, without the coefficients that the table holds
  typedef struct packed {
    logic                    enable;
    logic                    xmin_enable;
    logic                    pde_enable;
    hodo_flags_t             hodo_enable;
    sum_t                    emin;
    sum_t                    emax;
    logic [NHIT_W-1:0]       nmin;
    logic signed [COL_W-1:0] xmin;
  } cut_cfg_t;

  localparam cut_cfg_t CUT_RESET = '{
      enable: 1'b0,
      xmin_enable: 1'b0,
      pde_enable: 1'b0,
      hodo_enable: '0,
      emin: '0,
      emax: '1,
      nmin: '0,
      xmin: COL_W'(-32)
  };

  // The coefficients are read by the threshold table instead
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cut_cfg_t cut_fields(input cfg_single_t single);
    cut_cfg_t fields;
    fields.enable            = single.enable;
    fields.xmin_enable       = single.xmin_enable;
    fields.pde_enable        = single.pde_enable;
    fields.hodo_enable.l1    = single.l1_enable;
    fields.hodo_enable.l2    = single.l2_enable;
    fields.hodo_enable.l1l2  = single.l1l2_enable;
    fields.hodo_enable.l1l2x = single.l1l2x_enable;
    fields.emin              = single.emin;
    fields.emax              = single.emax;
    fields.nmin              = single.nmin;
    fields.xmin              = single.xmin;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit switch
  logic                                      switched_r;
  logic                                      switch_now;

  // Shared pipeline fields
  logic                                      s1_valid_r;
  frame_t                                    s1_frame_r;
  logic                                      s1_top_r;
  logic        [MAX_CLUSTERS-1:0]            s1_cluster_valid_r;
  sum_t        [MAX_CLUSTERS-1:0]            s1_energy_r;
  hodo_flags_t [MAX_CLUSTERS-1:0]            s1_hodo_r;
  logic        [MAX_CLUSTERS-1:0]            s1_align_err_r;

  logic                                      s2_valid_r;
  frame_t                                    s2_frame_r;
  logic                                      s2_top_r;
  logic        [MAX_CLUSTERS-1:0]            s2_align_err_r;

  logic        [MAX_CLUSTERS-1:0][COL_W-1:0] cluster_col;

  // Switch at the first frame at or after C
  assign switch_now = i_valid && i_commit_pending && !switched_r && frame_reached(
      i_frame, i_commit_frame
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switched_r <= 1'b0;
    end else if (!i_commit_pending) begin
      switched_r <= 1'b0;
    end else begin
      switched_r <= switched_r || switch_now;
    end
  end

  // Stage 1, register the clusters
  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      cluster_col[slot] = i_cluster[slot].col;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r         <= 1'b0;
      s1_cluster_valid_r <= '0;
    end else begin
      s1_valid_r         <= i_valid;
      s1_cluster_valid_r <= i_valid ? i_cluster_valid : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_frame_r <= i_frame;
    s1_top_r   <= i_top;
    s1_hodo_r  <= i_hodo;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      s1_energy_r[slot]    <= i_cluster[slot].energy;
      s1_align_err_r[slot] <= i_cluster[slot].align_err;
    end
  end

  // Stage 2, shared fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_frame_r     <= s1_frame_r;
    s2_top_r       <= s1_top_r;
    s2_align_err_r <= s1_align_err_r;
  end

  // Stage 3, outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_frame <= s2_frame_r;
    o_top   <= s2_top_r;
  end

  for (genvar inst = 0; inst < NUM_SINGLES; inst++) begin : g_instance
    cut_cfg_t                                      active_r;
    cut_cfg_t                                      cfg;
    logic         [MAX_CLUSTERS-1:0][THRESH_W-1:0] threshold;
    logic                                          table_ready;

    logic         [MAX_CLUSTERS-1:0]               s1_emin_r;
    logic         [MAX_CLUSTERS-1:0]               s1_emax_r;
    logic         [MAX_CLUSTERS-1:0]               s1_nmin_r;
    logic         [MAX_CLUSTERS-1:0]               s1_xmin_r;
    logic         [MAX_CLUSTERS-1:0][THRESH_W-1:0] s1_threshold_r;
    logic                                          s1_enable_r;
    logic                                          s1_xmin_enable_r;
    logic                                          s1_pde_enable_r;
    hodo_flags_t                                   s1_hodo_enable_r;

    single_cuts_t [MAX_CLUSTERS-1:0]               s2_cuts_r;
    logic         [MAX_CLUSTERS-1:0]               s2_pass_r;
    logic                                          s2_enable_r;

    logic                                          any_pass;
    logic         [      SLOT_W-1:0]               first_slot;

    // Active copy
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r <= CUT_RESET;
      end else if (switch_now) begin
        active_r <= cut_fields(i_cfg.single[inst]);
      end
    end

    assign cfg = switch_now ? cut_fields(i_cfg.single[inst]) : active_r;

    // Threshold table
    tct_pde_table u_table (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_commit_pending(i_commit_pending),
        .i_coef          (i_cfg.single[inst].pde),
        .i_switch        (switch_now),
        .i_use_pending   (switch_now),
        .i_col           (cluster_col),
        .o_threshold     (threshold),
        .o_ready         (table_ready)
    );

    // Stage 1, range cuts and threshold lookup
    always_ff @(posedge i_clk) begin
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        s1_emin_r[slot]      <= i_cluster[slot].energy >= cfg.emin;
        s1_emax_r[slot]      <= i_cluster[slot].energy <= cfg.emax;
        s1_nmin_r[slot]      <= i_cluster[slot].nhits >= cfg.nmin;
        s1_xmin_r[slot]      <= col_to_x(i_cluster[slot].col) >= cfg.xmin;
        s1_threshold_r[slot] <= threshold[slot];
      end
      s1_enable_r      <= cfg.enable;
      s1_xmin_enable_r <= cfg.xmin_enable;
      s1_pde_enable_r  <= cfg.pde_enable;
      s1_hodo_enable_r <= cfg.hodo_enable;
    end

    // Stage 2, threshold cut and pass
    always_ff @(posedge i_clk) begin
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        single_cuts_t cuts;
        cuts.emin  = s1_emin_r[slot];
        cuts.emax  = s1_emax_r[slot];
        cuts.nmin  = s1_nmin_r[slot];
        cuts.xmin  = s1_xmin_r[slot];
        cuts.pde   = {1'b0, s1_energy_r[slot]} >= s1_threshold_r[slot];
        cuts.l1    = s1_hodo_r[slot].l1;
        cuts.l2    = s1_hodo_r[slot].l2;
        cuts.l1l2  = s1_hodo_r[slot].l1l2;
        cuts.l1l2x = s1_hodo_r[slot].l1l2x;
        s2_cuts_r[slot] <= cuts;
        s2_pass_r[slot] <= s1_cluster_valid_r[slot] && cuts.emin && cuts.emax && cuts.nmin
            && (cuts.xmin || !s1_xmin_enable_r) && (cuts.pde || !s1_pde_enable_r)
            && ((s1_hodo_r[slot] | ~s1_hodo_enable_r) == '1);
      end
      s2_enable_r <= s1_valid_r && s1_enable_r;
    end

    // Stage 3, first passing cluster
    always_comb begin
      any_pass   = 1'b0;
      first_slot = '0;
      for (int slot = MAX_CLUSTERS - 1; slot >= 0; slot--) begin
        if (s2_pass_r[slot]) begin
          any_pass   = 1'b1;
          first_slot = SLOT_W'(slot);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_fire[inst] <= 1'b0;
      end else begin
        o_fire[inst] <= s2_valid_r && s2_enable_r && any_pass;
      end
    end

    always_ff @(posedge i_clk) begin
      if (s2_enable_r && any_pass) begin
        o_record[inst] <= single_record(
            INSTANCE_W'(inst),
            s2_top_r,
            s2_cuts_r[first_slot],
            first_slot,
            s2_frame_r,
            s2_align_err_r[first_slot]
        );
      end else begin
        o_record[inst] <= '0;
      end
    end

  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_bottom_follows_top :
  assert property (i_valid && i_top |=> i_valid && !i_top && (i_frame == $past(i_frame)));

  a_clusters_packed :
  assert property (i_valid |-> ((i_cluster_valid & (i_cluster_valid + 1'b1)) == '0));

  a_cluster_frame :
  assert property (i_valid |-> (i_cluster_valid == '0) || (i_cluster[0].frame == i_frame));

  a_cluster_column :
  assert property (i_valid |-> (i_cluster_valid == '0) || (i_cluster[0].col < COL_W'(COLS)));

  a_output_order :
  assert property (o_valid && o_top |=> o_valid && !o_top && (o_frame == $past(o_frame)));

  for (genvar inst = 0; inst < NUM_SINGLES; inst++) begin : g_instance_check
    a_table_ready_at_commit :
    assert property (switch_now |-> g_instance[inst].table_ready);

    a_fire_valid :
    assert property (o_fire[inst] |-> o_valid);
  end

  a_fixed_latency :
  assert property (i_valid |-> ##3 o_valid && (o_frame == $past(i_frame, 3)));
`endif

endmodule

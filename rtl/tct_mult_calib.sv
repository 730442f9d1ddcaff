// Multiplicity and calibration triggers

module tct_mult_calib
  import tct_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_rel_valid,
    input  frame_t                                    i_rel_frame,
    input  logic        [     NUM_AUX-1:0][RAW_W-1:0] i_rel_aux,
    input  logic                                      i_rel_err,
    input  logic                                      i_valid,
    input  frame_t                                    i_frame,
    input  logic                                      i_top,
    input  logic        [MAX_CLUSTERS-1:0]            i_cluster_valid,
    // Only the energy and the hit count of a cluster are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cluster_t    [MAX_CLUSTERS-1:0]            i_cluster,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ HODO_LAYERS-1:0]            i_layer,
    // Every unit takes the whole configuration and reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      i_commit_pending,
    input  frame_t                                    i_commit_frame,
    output logic                                      o_valid,
    output frame_t                                    o_frame,
    output logic                                      o_mult_fire,
    output record_t                                   o_mult_rec,
    output calib_fire_t                               o_calib_fire,
    output record_t                                   o_calib_rec
);

  localparam int COUNT_W = $clog2(MAX_CLUSTERS + 1);
  localparam int COSMIC_MAX = 256;

  // See the hodoscope ring: a lowered ALIGN_DELAY can release up to 81 frames ahead before the
  // clusters of an evaluated frame arrive, so 128 frames keep every entry until it is read.
  localparam int RING_FRAMES = 128;
  localparam int RING_W = $clog2(RING_FRAMES);

  // Release decisions of one frame
  typedef struct packed {
    logic align_err;
    logic led;
    logic cosmic;
    logic pulser;
    logic cosmic_top;
    logic cosmic_bottom;
  } release_bits_t;

  localparam int RING_DATA_W = $bits(release_bits_t);

  // Cluster-side configuration
  typedef struct packed {
    cfg_mult_t mult;
    logic      hodo_top_enable;
    logic      hodo_bottom_enable;
  } cluster_cfg_t;

  localparam cfg_calib_t CALIB_RESET = '{
      led_enable: 1'b0,
      cosmic_top_enable: 1'b0,
      cosmic_bottom_enable: 1'b0,
      hodo_top_enable: 1'b0,
      hodo_bottom_enable: 1'b0,
      pulser_enable: 1'b0,
      pulser_random: 1'b0,
      led_threshold: '0,
      cosmic_threshold: '0,
      cosmic_window: '0,
      pulser_step: '0
  };

  localparam cluster_cfg_t CLUSTER_RESET = '{
      mult: '{
          enable: 1'b0,
          emin: '0,
          emax: '1,
          nmin: '0,
          window: MULT_WINDOW_W'(1),
          top_min: '0,
          bottom_min: '0,
          total_min: '0
      },
      hodo_top_enable: 1'b0,
      hodo_bottom_enable: 1'b0
  };

  // An aux line passes when it carries a pulse at or above its threshold
  function automatic logic line_passes(input logic [RAW_W-1:0] amplitude,
                                       input logic [RAW_W-1:0] threshold);
    return (amplitude != '0) && (amplitude >= threshold);
  endfunction

  // Release side
  logic                                            rel_switched_r;
  logic                                            rel_switch;
  cfg_calib_t                                      rel_active_r;
  cfg_calib_t                                      rel_cfg;
  logic                                            r0_valid_r;
  frame_t                                          r0_frame_r;
  logic          [        NUM_AUX-1:0][ RAW_W-1:0] r0_aux_r;
  logic                                            r0_err_r;
  // The hodoscope enables of this copy are not used, because the cluster side takes its own
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_calib_t                                      r0_cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                            r1_valid_r;
  frame_t                                          r1_frame_r;
  logic                                            r1_err_r;
  logic                                            r1_led_r;
  logic                                            r1_top_pass_r;
  logic                                            r1_bottom_pass_r;
  logic                                            r1_top_enable_r;
  logic                                            r1_bottom_enable_r;
  logic          [COSMIC_WINDOW_W-1:0]             r1_window_r;

  logic                                            r2_valid_r;
  frame_t                                          r2_frame_r;
  logic                                            r2_err_r;
  logic                                            r2_led_r;
  logic                                            r2_top_pass_r;
  logic                                            r2_bottom_pass_r;
  logic                                            r2_pulser_r;
  logic                                            cosmic;
  release_bits_t                                   ring_wentry;

  // Release ring
  logic          [    RING_DATA_W-1:0]             ring_rdata;

  // Cluster side
  logic                                            cl_switched_r;
  logic                                            cl_switch;
  cluster_cfg_t                                    cl_active_r;
  cluster_cfg_t                                    cl_cfg;
  logic          [   MAX_CLUSTERS-1:0]             cluster_pass;
  logic                                            k0_valid_r;
  logic                                            k0_top_r;
  frame_t                                          k0_frame_r;
  logic          [   MAX_CLUSTERS-1:0]             k0_cluster_valid_r;
  sum_t          [   MAX_CLUSTERS-1:0]             k0_energy_r;
  logic          [   MAX_CLUSTERS-1:0][NHIT_W-1:0] k0_nhits_r;
  logic          [    HODO_LAYERS-1:0]             k0_layer_r;
  cluster_cfg_t                                    k0_cfg_r;
  logic          [        COUNT_W-1:0]             cluster_count;

  logic                                            k1_valid_r;
  logic                                            k1_top_r;
  frame_t                                          k1_frame_r;
  logic          [        COUNT_W-1:0]             k1_count_r;
  logic          [    HODO_LAYERS-1:0]             k1_layer_r;
  cluster_cfg_t                                    k1_cfg_r;

  logic          [        COUNT_W-1:0]             top_count_r;
  logic          [    HODO_LAYERS-1:0]             top_layer_r;

  logic                                            k2_valid_r;
  frame_t                                          k2_frame_r;
  logic          [        COUNT_W-1:0]             k2_top_count_r;
  logic          [        COUNT_W-1:0]             k2_bottom_count_r;
  logic                                            k2_hodo_top_r;
  logic                                            k2_hodo_bottom_r;
  release_bits_t                                   k2_bits_r;
  cluster_cfg_t                                    k2_cfg_r;


  logic                                            k3_valid_r;
  frame_t                                          k3_frame_r;
  logic                                            k3_hodo_top_r;
  logic                                            k3_hodo_bottom_r;
  release_bits_t                                   k3_bits_r;
  cluster_cfg_t                                    k3_cfg_r;
  logic          [    MULT_HALF_W-1:0]             top_sum;
  logic          [    MULT_HALF_W-1:0]             bottom_sum;

  logic                                            k4_valid_r;
  frame_t                                          k4_frame_r;
  logic          [    MULT_HALF_W-1:0]             k4_top_sum_r;
  logic          [    MULT_HALF_W-1:0]             k4_bottom_sum_r;
  logic                                            k4_hodo_top_r;
  logic                                            k4_hodo_bottom_r;
  release_bits_t                                   k4_bits_r;
  cluster_cfg_t                                    k4_cfg_r;
  logic          [   MULT_TOTAL_W-1:0]             total_sum;
  logic                                            mult_fire;
  calib_fire_t                                     calib_fire;
  calib_flags_t                                    calib_flags;
  logic                                            align_err;

  // Switch at the release of the first frame at or after C
  assign rel_switch = i_rel_valid && i_commit_pending && !rel_switched_r && frame_reached(
      i_rel_frame, i_commit_frame
  );
  assign rel_cfg = rel_switch ? i_cfg.calib : rel_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_switched_r <= 1'b0;
      rel_active_r   <= CALIB_RESET;
    end else begin
      if (!i_commit_pending) begin
        rel_switched_r <= 1'b0;
      end else begin
        rel_switched_r <= rel_switched_r || rel_switch;
      end
      if (rel_switch) begin
        rel_active_r <= i_cfg.calib;
      end
    end
  end

  // Stage 0, register the release with its configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r0_valid_r <= 1'b0;
    end else begin
      r0_valid_r <= i_rel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    r0_frame_r <= i_rel_frame;
    r0_aux_r   <= i_rel_aux;
    r0_err_r   <= i_rel_err;
    r0_cfg_r   <= rel_cfg;
  end

  // Step the pulser once per released frame
  tct_mult_calib_pulser u_pulser (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (rel_switch),
      .i_step      (r0_valid_r),
      .i_enable    (r0_cfg_r.pulser_enable),
      .i_random    (r0_cfg_r.pulser_random),
      .i_phase_step(r0_cfg_r.pulser_step),
      .o_fire      (r2_pulser_r)
  );

  // Stage 1, aux lines against their thresholds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= r0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_frame_r <= r0_frame_r;
    r1_err_r <= r0_err_r;
    r1_led_r <= r0_cfg_r.led_enable && line_passes(r0_aux_r[AUX_LED], r0_cfg_r.led_threshold);
    r1_top_pass_r <= line_passes(r0_aux_r[AUX_COSMIC_TOP], r0_cfg_r.cosmic_threshold);
    r1_bottom_pass_r <= line_passes(r0_aux_r[AUX_COSMIC_BOTTOM], r0_cfg_r.cosmic_threshold);
    r1_top_enable_r <= r0_cfg_r.cosmic_top_enable;
    r1_bottom_enable_r <= r0_cfg_r.cosmic_bottom_enable;
    r1_window_r        <= r0_cfg_r.cosmic_window[COSMIC_WINDOW_W-1]
        ? COSMIC_WINDOW_W'(COSMIC_MAX) : r0_cfg_r.cosmic_window;
  end

  // Stage 2, cosmic coincidence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r2_frame_r <= r1_frame_r;
    r2_err_r   <= r1_err_r;
    r2_led_r   <= r1_led_r;
  end

  tct_mult_calib_cosmic u_cosmic (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (r1_valid_r),
      .i_frame        (r1_frame_r),
      .i_top_pass     (r1_top_pass_r),
      .i_bottom_pass  (r1_bottom_pass_r),
      .i_top_enable   (r1_top_enable_r),
      .i_bottom_enable(r1_bottom_enable_r),
      .i_window       (r1_window_r),
      .o_cosmic       (cosmic),
      .o_top_pass     (r2_top_pass_r),
      .o_bottom_pass  (r2_bottom_pass_r)
  );

  // Store the release decisions until the clusters of the frame arrive
  // Clusters come only for released frames, so every lookup finds its own entry, which an
  // assertion checks against a copy of the frame numbers kept in simulation only. The lookup
  // goes out with the top half, and its entry returns as the bottom half reaches stage 1.
  always_comb begin
    ring_wentry.align_err     = r2_err_r;
    ring_wentry.led           = r2_led_r;
    ring_wentry.cosmic        = cosmic;
    ring_wentry.pulser        = r2_pulser_r;
    ring_wentry.cosmic_top    = r2_top_pass_r;
    ring_wentry.cosmic_bottom = r2_bottom_pass_r;
  end

  tct_ram_1r1w #(
      .DEPTH(RING_FRAMES),
      .WIDTH(RING_DATA_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (r2_valid_r),
      .i_waddr(r2_frame_r[RING_W-1:0]),
      .i_wdata(ring_wentry),
      .i_re   (i_valid && i_top),
      .i_raddr(i_frame[RING_W-1:0]),
      .o_rdata(ring_rdata)
  );

  // Switch at the clusters of the first frame at or after C
  assign cl_switch = i_valid && i_commit_pending && !cl_switched_r && frame_reached(
      i_frame, i_commit_frame
  );
  assign cl_cfg = cl_switch ? cluster_cfg_t
'{
          mult: i_cfg.mult,
          hodo_top_enable: i_cfg.calib.hodo_top_enable,
          hodo_bottom_enable: i_cfg.calib.hodo_bottom_enable
      }
      : cl_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cl_switched_r <= 1'b0;
      cl_active_r   <= CLUSTER_RESET;
    end else begin
      if (!i_commit_pending) begin
        cl_switched_r <= 1'b0;
      end else begin
        cl_switched_r <= cl_switched_r || cl_switch;
      end
      if (cl_switch) begin
        cl_active_r <= cl_cfg;
      end
    end
  end

  // Stage 0, register the half with its configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k0_valid_r <= 1'b0;
    end else begin
      k0_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    k0_top_r <= i_top;
    k0_cluster_valid_r <= i_cluster_valid;
    k0_frame_r <= i_frame;
    k0_layer_r <= i_layer;
    k0_cfg_r <= cl_cfg;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      k0_energy_r[slot] <= i_cluster[slot].energy;
      k0_nhits_r[slot]  <= i_cluster[slot].nhits;
    end
  end

  // Count the clusters that pass the multiplicity cut
  always_comb begin
    cluster_count = '0;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      cluster_pass[slot] = k0_cluster_valid_r[slot] && (k0_energy_r[slot] >= k0_cfg_r.mult.emin)
          && (k0_energy_r[slot] <= k0_cfg_r.mult.emax) && (k0_nhits_r[slot] >= k0_cfg_r.mult.nmin);
      cluster_count = cluster_count + COUNT_W'(cluster_pass[slot]);
    end
  end

  // Stage 1, one half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k1_valid_r <= 1'b0;
    end else begin
      k1_valid_r <= k0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    k1_top_r   <= k0_top_r;
    k1_frame_r <= k0_frame_r;
    k1_count_r <= cluster_count;
    k1_layer_r <= k0_layer_r;
    k1_cfg_r   <= k0_cfg_r;
  end

  // Hold the top half until the bottom half completes the frame
  always_ff @(posedge i_clk) begin
    if (k1_valid_r && k1_top_r) begin
      top_count_r <= k1_count_r;
      top_layer_r <= k1_layer_r;
    end
  end

  // Stage 2, the whole frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k2_valid_r <= 1'b0;
    end else begin
      k2_valid_r <= k1_valid_r && !k1_top_r;
    end
  end

  always_ff @(posedge i_clk) begin
    k2_frame_r        <= k1_frame_r;
    k2_top_count_r    <= top_count_r;
    k2_bottom_count_r <= k1_count_r;
    k2_hodo_top_r     <= top_layer_r == '1;
    k2_hodo_bottom_r  <= k1_layer_r == '1;
    k2_bits_r         <= release_bits_t'(ring_rdata);
    k2_cfg_r          <= k1_cfg_r;
  end

  // Sum the counts over the window
  tct_mult_calib_window #(
      .COUNT_W(COUNT_W)
  ) u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame       (k1_frame_r),
      .i_window      (k1_cfg_r.mult.window),
      .i_valid       (k2_valid_r),
      .i_write_frame (k2_frame_r),
      .i_top_count   (k2_top_count_r),
      .i_bottom_count(k2_bottom_count_r),
      .o_top_sum     (top_sum),
      .o_bottom_sum  (bottom_sum)
  );

  // Stage 3, window sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k3_valid_r <= 1'b0;
    end else begin
      k3_valid_r <= k2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    k3_frame_r       <= k2_frame_r;
    k3_hodo_top_r    <= k2_hodo_top_r;
    k3_hodo_bottom_r <= k2_hodo_bottom_r;
    k3_bits_r        <= k2_bits_r;
    k3_cfg_r         <= k2_cfg_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k4_valid_r <= 1'b0;
    end else begin
      k4_valid_r <= k3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    k4_frame_r       <= k3_frame_r;
    k4_top_sum_r     <= top_sum;
    k4_bottom_sum_r  <= bottom_sum;
    k4_hodo_top_r    <= k3_hodo_top_r;
    k4_hodo_bottom_r <= k3_hodo_bottom_r;
    k4_bits_r        <= k3_bits_r;
    k4_cfg_r         <= k3_cfg_r;
  end

  // Stage 4, decisions and records
  assign total_sum = MULT_TOTAL_W'(k4_top_sum_r) + MULT_TOTAL_W'(k4_bottom_sum_r);
  assign mult_fire = k4_cfg_r.mult.enable && (k4_top_sum_r >= k4_cfg_r.mult.top_min)
      && (k4_bottom_sum_r >= k4_cfg_r.mult.bottom_min) && (total_sum >= k4_cfg_r.mult.total_min);
  assign align_err = k4_bits_r.align_err;

  always_comb begin
    calib_fire.led = k4_bits_r.led;
    calib_fire.cosmic = k4_bits_r.cosmic;
    calib_fire.pulser = k4_bits_r.pulser;
    calib_fire.hodo     = (k4_cfg_r.hodo_top_enable || k4_cfg_r.hodo_bottom_enable)
        && (k4_hodo_top_r || !k4_cfg_r.hodo_top_enable)
        && (k4_hodo_bottom_r || !k4_cfg_r.hodo_bottom_enable);
    calib_flags.cosmic_top = k4_bits_r.cosmic_top;
    calib_flags.cosmic_bottom = k4_bits_r.cosmic_bottom;
    calib_flags.hodo_top = k4_hodo_top_r;
    calib_flags.hodo_bottom = k4_hodo_bottom_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid      <= 1'b0;
      o_mult_fire  <= 1'b0;
      o_calib_fire <= '0;
    end else begin
      o_valid      <= k4_valid_r;
      o_mult_fire  <= k4_valid_r && mult_fire;
      o_calib_fire <= k4_valid_r ? calib_fire : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_frame <= k4_frame_r;
    if (mult_fire) begin
      o_mult_rec <= mult_record(total_sum, k4_bottom_sum_r, k4_top_sum_r, k4_frame_r, align_err);
    end else begin
      o_mult_rec <= '0;
    end
    if (calib_fire != '0) begin
      o_calib_rec <= calib_record(calib_fire, calib_flags, k4_frame_r, align_err);
    end else begin
      o_calib_rec <= '0;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Inputs
  a_release_once_per_frame :
  assert property (i_rel_valid |=> !i_rel_valid);

  a_bottom_follows_top :
  assert property (i_valid && i_top |=> i_valid && !i_top && (i_frame == $past(i_frame)));

  a_top_first :
  assert property (i_valid && !i_top |-> $past(i_valid && i_top));

  // Every evaluated frame was released since reset and is still in the ring
  frame_t ring_frame_r[RING_FRAMES];
  frame_t ring_read_frame_r;

  always_ff @(posedge i_clk) begin
    if (r2_valid_r) begin
      ring_frame_r[r2_frame_r[RING_W-1:0]] <= r2_frame_r;
    end
    if (i_valid && i_top) begin
      ring_read_frame_r <= ring_frame_r[i_frame[RING_W-1:0]];
    end
  end

  a_release_found :
  assert property (k0_valid_r && k0_top_r |-> ring_read_frame_r == k0_frame_r);

  // Outputs
  a_one_output_per_frame :
  assert property (o_valid |=> !o_valid);

  a_fixed_latency :
  assert property (i_valid && !i_top |-> ##MULT_CALIB_LATENCY o_valid && (o_frame == $past(
      i_frame, MULT_CALIB_LATENCY
  )));

  a_fire_valid_only :
  assert property (o_mult_fire || (o_calib_fire != '0) |-> o_valid);

  a_outputs_known :
  assert property (!$isunknown({o_valid, o_mult_fire, o_calib_fire}));

  a_records_known :
  assert property (o_valid |-> !$isunknown({o_mult_rec, o_calib_rec, o_frame}));
`endif

endmodule

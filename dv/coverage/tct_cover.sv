// Test plan cover points

module tct_timebase_cover
  import tct_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_mon_snapshot,
    input logic               i_mon_clear,
    input logic               i_synced,
    input logic               i_sync_mismatch,
    input logic               i_rel_valid,
    input logic [ALIGN_W-1:0] i_align_delay
);

  // Remember the delay in force before each cycle
  logic [ALIGN_W-1:0] align_delay_r;

  always_ff @(posedge i_clk) begin
    align_delay_r <= i_align_delay;
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Sync and release
  c_sync_taken :
  cover property (!i_synced ##1 i_synced);

  c_release :
  cover property (i_rel_valid);

  c_sync_mismatch :
  cover property (i_sync_mismatch);

  // Counter snapshot and clear in one cycle
  c_snapshot_with_clear :
  cover property (i_mon_snapshot && i_mon_clear);

  // A lower and a higher ALIGN_DELAY taking effect. The delay in force changes ahead of the
  // realignment pulse, so the change itself is covered. The cycle before must be out of reset,
  // because the remembered delay holds a random value until then.
  c_align_lowered :
  cover property (i_rst_n ##1 i_align_delay < align_delay_r);

  c_align_raised :
  cover property (i_rst_n ##1 i_align_delay > align_delay_r);

endmodule

module tct_link_rx_cover
  import tct_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_LINKS-1:0] i_link_valid,
    input logic                 i_rel_valid,
    input logic                 i_rel_err
);

  default clocking @(posedge i_clk);
  endclocking

  // Released frame with the alignment error flag
  c_align_error_frame :
  cover property (disable iff (!i_rst_n) i_rel_valid && i_rel_err);

  // A record in the first cycle of a later reset. Earlier cycles of the run are required because
  // random start values on the link inputs would otherwise count in the initial reset.
  c_reset_link_traffic :
  cover property (i_rst_n ##1 !i_rst_n && |i_link_valid);

endmodule

module tct_link_counters_cover
  import tct_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic [NUM_LINK_COUNTERS-1:0] i_sequence_events,
    input logic [NUM_LINK_COUNTERS-1:0] i_check_events,
    input logic                         i_missing,
    input logic                         i_incomplete,
    input logic                         i_flushed_any
);

  logic [NUM_LINK_COUNTERS-1:0] events;
  always_comb begin
    events = i_sequence_events | i_check_events;
    events[LCNT_MISSING] = events[LCNT_MISSING] | i_missing;
    events[LCNT_INCOMPLETE] = events[LCNT_INCOMPLETE] | i_incomplete;
    events[LCNT_FLUSHED] = events[LCNT_FLUSHED] | i_flushed_any;
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // One point per counter class
  c_link_late :
  cover property (events[LCNT_LATE]);

  c_link_missing :
  cover property (events[LCNT_MISSING]);

  c_link_duplicate :
  cover property (events[LCNT_DUPLICATE]);

  c_link_incomplete :
  cover property (events[LCNT_INCOMPLETE]);

  c_link_protocol :
  cover property (events[LCNT_PROTOCOL]);

  c_link_overflow :
  cover property (events[LCNT_OVERFLOW]);

  c_link_unlocked :
  cover property (events[LCNT_UNLOCKED]);

  c_link_flushed :
  cover property (events[LCNT_FLUSHED]);

endmodule

module tct_seed_cover
  import tct_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_rel_valid,
    input frame_t           i_rel_frame,
    input logic   [K_W-1:0] i_hit_window,
    input logic             i_commit_pending,
    input frame_t           i_commit_frame,
    input logic             i_valid,
    input logic             i_top,
    input logic             i_seed_any
);

  // Follow the hit window in force from the ports. The switch is taken at the release of frame C,
  // which can be a few frames away from the unit's own switch point but never misses a commit.
  logic   [K_W-1:0] window_r;
  frame_t           commit_distance;
  logic             commit_reached;

  assign commit_distance = i_rel_frame - i_commit_frame;
  assign commit_reached  = i_commit_pending && i_rel_valid && !commit_distance[FRAME_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= K_W'(K_MAX);
    end else if (commit_reached) begin
      window_r <= i_hit_window;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Commit that changes the hit window
  c_k_changed :
  cover property (commit_reached && i_hit_window != window_r);

  // Hit window in force
  c_eval_k0 :
  cover property (i_valid && window_r == '0);

  c_eval_k4 :
  cover property (i_valid && window_r >= K_W'(K_MAX));

  // Seeds in each half
  c_seed_top :
  cover property (i_valid && i_top && i_seed_any);

  c_seed_bottom :
  cover property (i_valid && !i_top && i_seed_any);

endmodule

module tct_compact_cover
  import tct_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_valid,
    input logic [MAX_CLUSTERS-1:0] i_cluster_valid,
    input logic                    i_overflow_event
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Full half-frame and overflow
  c_four_clusters :
  cover property (i_valid && &i_cluster_valid);

  c_compact_overflow :
  cover property (i_overflow_event);

endmodule

module tct_single_cover
  import tct_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_valid,
    input logic [NUM_SINGLES-1:0] i_fire
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Any instance firing
  c_single_fire :
  cover property (i_valid && |i_fire);

endmodule

module tct_trig_out_cover
  import tct_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_rel_valid,
    input frame_t                 i_rel_frame,
    input logic   [LATENCY_W-1:0] i_latency,
    input logic                   i_commit_pending,
    input frame_t                 i_commit_frame,
    input logic                   i_trig_valid,
    input logic                   i_trig_late
);

  localparam int LATENCY_512NS = 128;

  // Follow LATENCY in force from the ports, switching at the release of frame C as the seed
  // cover points do
  logic   [LATENCY_W-1:0] latency_r;
  frame_t                 commit_distance;
  logic                   commit_reached;

  assign commit_distance = i_rel_frame - i_commit_frame;
  assign commit_reached  = i_commit_pending && i_rel_valid && !commit_distance[FRAME_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_r <= LATENCY_W'(RESET_LATENCY);
    end else if (commit_reached) begin
      latency_r <= i_latency;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Words on time and late
  c_word_on_time :
  cover property (i_trig_valid && !i_trig_late);

  c_word_late :
  cover property (i_trig_valid && i_trig_late);

  // Words on time at 512 ns and at the longest latency of the build
  c_word_latency_512ns :
  cover property (i_trig_valid && !i_trig_late && latency_r == LATENCY_W'(LATENCY_512NS));

  c_word_latency_max :
  cover property (i_trig_valid && !i_trig_late && latency_r == LATENCY_W'(LATENCY_MAX));

  // Reset asserted just after a word left, with later words in the ring. The default disable
  // would end the sequence at the reset, so it is turned off here.
  c_reset_after_word :
  cover property (disable iff (1'b0) i_rst_n && i_trig_valid ##1 !i_rst_n);

endmodule

module tct_readout_cover (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_axis_tready,
    input logic        i_busy,
    input logic        i_axis_tvalid,
    input logic [63:0] i_axis_tdata,
    input logic        i_axis_tlast,
    input logic        i_drop_event
);

  localparam int TRAILER_TRUNC = 54;
  localparam int TRAILER_LOST = 53;
  localparam int TRAILER_DROPPED = 52;

  logic word_sent;
  logic trailer_sent;
  logic in_event_r;

  assign word_sent = i_axis_tvalid && i_axis_tready;
  assign trailer_sent = word_sent && i_axis_tlast;

  // Track an event from its header to its trailer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_event_r <= 1'b0;
    end else if (word_sent) begin
      in_event_r <= !i_axis_tlast;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  // Accept queue
  c_busy :
  cover property (disable iff (!i_rst_n) i_busy);

  c_l1a_drop :
  cover property (disable iff (!i_rst_n) i_drop_event);

  // Trailer flags
  c_event_l1a_dropped :
  cover property (disable iff (!i_rst_n) trailer_sent && i_axis_tdata[TRAILER_DROPPED]);

  c_event_data_lost :
  cover property (disable iff (!i_rst_n) trailer_sent && i_axis_tdata[TRAILER_LOST]);

  c_event_trunc_limit :
  cover property (disable iff (!i_rst_n) trailer_sent && i_axis_tdata[TRAILER_TRUNC]);

  // Backpressure inside an event
  c_stall_mid_event :
  cover property (disable iff (!i_rst_n) in_event_r && i_axis_tvalid && !i_axis_tready);

  // Reset asserted while an event is on the stream. The run must be out of reset in the cycle
  // before, because the tracking flop holds a random value until the first reset.
  c_reset_mid_event :
  cover property (i_rst_n && in_event_r ##1 !i_rst_n);

endmodule

module tct_csr_cover
  import tct_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic                  i_commit_bit,
    input logic                  i_pready,
    input logic                  i_pslverr,
    input logic                  i_irq,
    input logic                  i_commit_pending
);

  logic access;
  logic commit_write;

  assign access = i_psel && i_penable && i_pready;
  assign commit_write = access && i_pwrite && i_paddr == REG_COMMIT && i_commit_bit;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Transfer errors
  c_apb_error :
  cover property (access && i_pslverr);

  // Commit requests
  c_commit_accepted :
  cover property (commit_write && !i_pslverr ##1 i_commit_pending);

  c_commit_refused :
  cover property (commit_write && !i_pslverr ##1 !i_commit_pending);

  c_commit_while_pending :
  cover property (commit_write && i_pslverr && i_commit_pending);

  // Interrupt line
  c_irq :
  cover property (i_irq);

endmodule

module tct_unit_cover
  import tct_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_position_valid,
    input logic        [MAX_CLUSTERS-1:0] i_position_slots,
    input logic                           i_pair_valid,
    input logic        [   NUM_PAIRS-1:0] i_pair_fire,
    input logic                           i_hodo_valid,
    input hodo_flags_t [MAX_CLUSTERS-1:0] i_hodo_flags,
    input logic                           i_mc_valid,
    input logic                           i_mult_fire,
    input calib_fire_t                    i_calib_fire,
    input logic                           i_realign
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Four positions in one half
  c_position_four :
  cover property (i_position_valid && i_position_slots[MAX_CLUSTERS-1]);

  // Pair and hodoscope decisions
  c_pair_fire :
  cover property (i_pair_valid && (i_pair_fire != '0));

  c_hodo_layers_matched_x :
  cover property (i_hodo_valid && (i_hodo_flags[0].l1l2x || i_hodo_flags[1].l1l2x));

  // Multiplicity and calibration triggers
  c_mult_fire :
  cover property (i_mc_valid && i_mult_fire);

  c_led_fire :
  cover property (i_mc_valid && i_calib_fire.led);

  c_cosmic_fire :
  cover property (i_mc_valid && i_calib_fire.cosmic);

  c_hodo_calib_fire :
  cover property (i_mc_valid && i_calib_fire.hodo);

  c_pulser_fire :
  cover property (i_mc_valid && i_calib_fire.pulser);

  // Realignment after an ALIGN_DELAY change
  c_realign :
  cover property (i_realign);

endmodule

// Attach the cover points through the unit ports
bind tct_timebase tct_timebase_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_mon_snapshot (i_mon_snapshot),
    .i_mon_clear    (i_mon_clear),
    .i_synced       (o_synced),
    .i_sync_mismatch(o_sync_mismatch),
    .i_rel_valid    (o_rel_valid),
    .i_align_delay  (o_align_delay)
);

bind tct_link_rx tct_link_rx_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_link_valid(i_link_valid),
    .i_rel_valid (o_rel_valid),
    .i_rel_err   (o_rel_err)
);

bind tct_link_counters tct_link_counters_cover u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_sequence_events(i_sequence_events),
    .i_check_events   (i_check_events),
    .i_missing        (i_missing),
    .i_incomplete     (i_incomplete),
    .i_flushed_any    (i_flushed != '0)
);

bind tct_seed tct_seed_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rel_valid     (i_rel_valid),
    .i_rel_frame     (i_rel_frame),
    .i_hit_window    (i_cfg.cluster.hit_window),
    .i_commit_pending(i_commit_pending),
    .i_commit_frame  (i_commit_frame),
    .i_valid         (o_valid),
    .i_top           (o_top),
    .i_seed_any      (|o_seed)
);

bind tct_compact tct_compact_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (o_valid),
    .i_cluster_valid (o_cluster_valid),
    .i_overflow_event(o_overflow_event)
);

bind tct_single tct_single_cover u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(o_valid),
    .i_fire (o_fire)
);

bind tct_trig_out tct_trig_out_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rel_valid     (i_rel_valid),
    .i_rel_frame     (i_rel_frame),
    .i_latency       (i_cfg.run.latency),
    .i_commit_pending(i_commit_pending),
    .i_commit_frame  (i_commit_frame),
    .i_trig_valid    (o_trig_valid),
    .i_trig_late     (o_trig_late)
);

bind tct_readout tct_readout_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_axis_tready(i_axis_tready),
    .i_busy       (o_busy),
    .i_axis_tvalid(o_axis_tvalid),
    .i_axis_tdata (o_axis_tdata),
    .i_axis_tlast (o_axis_tlast),
    .i_drop_event (o_drop_event)
);

bind tct_csr tct_csr_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_psel          (i_psel),
    .i_penable       (i_penable),
    .i_pwrite        (i_pwrite),
    .i_paddr         (i_paddr),
    .i_commit_bit    (i_pwdata[0]),
    .i_pready        (o_pready),
    .i_pslverr       (o_pslverr),
    .i_irq           (o_irq),
    .i_commit_pending(o_commit_pending)
);

bind tct_top tct_unit_cover u_unit_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_position_valid(position_valid),
    .i_position_slots(position_slot_valid),
    .i_pair_valid    (pair_valid),
    .i_pair_fire     (pair_fire),
    .i_hodo_valid    (hodo_valid),
    .i_hodo_flags    (hodo_flags),
    .i_mc_valid      (mc_valid),
    .i_mult_fire     (mult_fire),
    .i_calib_fire    (calib_fire),
    .i_realign       (realign)
);

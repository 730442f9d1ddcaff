// Trigger word output

module tct_trig_out
  import tct_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_phase,
    input  frame_t                        i_frame,
    input  logic                          i_rel_valid,
    input  frame_t                        i_rel_frame,
    input  frame_t                        i_sync_frame,
    input  logic                          i_synced,
    input  logic        [    ALIGN_W-1:0] i_align_delay,
    input  logic                          i_single_valid,
    input  frame_t                        i_single_frame,
    input  logic                          i_single_top,
    input  logic        [NUM_SINGLES-1:0] i_single_fire,
    input  logic                          i_pair_valid,
    input  frame_t                        i_pair_frame,
    input  logic        [  NUM_PAIRS-1:0] i_pair_fire,
    input  logic                          i_mc_valid,
    input  frame_t                        i_mc_frame,
    input  logic                          i_mult_fire,
    input  calib_fire_t                   i_calib_fire,
    // Every unit takes the whole configuration and reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_commit_pending,
    input  frame_t                        i_commit_frame,
    input  logic                          i_out_enable,
    input  logic                          i_mon_snapshot,
    input  logic                          i_mon_clear,
    input  logic        [ APB_ADDR_W-1:0] i_mon_addr,
    output logic                          o_trig_valid,
    output logic        [  TRIG_BITS-1:0] o_trig_word,
    output frame_t                        o_trig_frame,
    output logic                          o_trig_late,
    output logic                          o_late_event,
    output logic                          o_source_valid,
    output logic        [NUM_SOURCES-1:0] o_source,
    output logic        [ APB_DATA_W-1:0] o_mon_rdata
);

  // The gather window covers the word-ready delay plus the largest ALIGN_DELAY drop, whose
  // skipped releases make the finalize pointer fall behind and catch up one frame per cycle.
  localparam int ACC_SPAN = ALIGN_DELAY_MAX - ALIGN_DELAY_MIN + WORD_READY_FRAMES + 2;
  localparam int ACC_W = $clog2(ACC_SPAN);
  localparam int ACC_FRAMES = 1 << ACC_W;
  localparam int SOURCE_SLOTS = 1 << SRC_W;
  localparam int LATE_MARGIN = WORD_READY_FRAMES + 1;
  localparam int NUM_SCALERS = 2 * TRIG_BITS + 2;
  localparam int LATE_SCALER = 2 * TRIG_BITS;
  localparam int SENT_SCALER = 2 * TRIG_BITS + 1;
  localparam int SCALER_W = $clog2(NUM_SCALERS);

  typedef logic [TRIG_BITS-1:0][SRC_W-1:0] map_t;
  typedef logic [TRIG_BITS-1:0][PRESCALE_W-1:0] prescale_t;
  typedef frame_t [ACC_FRAMES-1:0] acc_tag_t;
  typedef logic [ACC_FRAMES-1:0][NUM_SOURCES-1:0] acc_fire_t;

  function automatic logic frame_after(input frame_t frame, input frame_t target);
    return frame_reached(frame, target) && (frame != target);
  endfunction

  // Gather window
  logic      [  ACC_FRAMES-1:0] acc_released_r;
  acc_tag_t                     acc_tag_r;
  acc_fire_t                    acc_fire_r;
  logic      [       ACC_W-1:0] rel_slot;
  logic      [       ACC_W-1:0] single_slot;
  logic      [       ACC_W-1:0] pair_slot;
  logic      [       ACC_W-1:0] mc_slot;
  logic      [ NUM_SOURCES-1:0] single_bits;
  logic      [ NUM_SOURCES-1:0] pair_bits;
  logic      [ NUM_SOURCES-1:0] mc_bits;
  logic                         single_match;
  logic                         pair_match;
  logic                         mc_match;

  // Finalize pointer
  logic                         started_r;
  frame_t                       ptr_r;
  frame_t                       ptr_nxt;
  frame_t                       rel_last_r;
  frame_t                       rel_lag;
  frame_t                       last_lag;
  logic                         due;
  logic                         scheduled;
  logic                         next_released_r;
  frame_t                       next_tag_r;
  logic      [ NUM_SOURCES-1:0] next_fire_r;
  logic                         exists;
  logic                         on_schedule;

  // Lowered ALIGN_DELAY
  logic                         jump_now;
  logic                         jump_pending_r;
  frame_t                       jump_last_r;
  frame_t                       jump_next_r;
  logic      [     ALIGN_W-1:0] jump_delay_r;
  frame_t                       jump_last;
  frame_t                       jump_next;
  logic      [     ALIGN_W-1:0] old_delay;
  logic                         before_jump;
  logic                         skip;
  logic      [     ALIGN_W-1:0] word_delay;

  // Configuration
  logic                         switched_r;
  logic                         switch_armed_r;
  logic                         switch_now;
  map_t                         map_r;
  prescale_t                    prescale_r;
  logic      [   LATENCY_W-1:0] latency_r;
  map_t                         map_use;
  prescale_t                    prescale_use;
  logic      [   LATENCY_W-1:0] latency_use;

  // Map and prescale
  logic      [SOURCE_SLOTS-1:0] sources;
  logic      [   TRIG_BITS-1:0] mapped;
  logic      [   TRIG_BITS-1:0] scaled;
  logic      [  PRESCALE_W-1:0] count_r         [  TRIG_BITS];
  logic      [  PRESCALE_W-1:0] count_base      [  TRIG_BITS];
  logic                         late;

  // Finalized word
  logic                         fin_valid_r;
  logic                         fin_late_r;
  frame_t                       fin_frame_r;
  logic      [   TRIG_BITS-1:0] fin_word_r;
  logic                         late_wait_r;
  logic                         late_go_r;

  // On-time word from the ring
  logic                         ontime_load;
  frame_t                       load_frame;
  logic                         bypass_hit;
  logic      [   TRIG_BITS-1:0] ring_word;

  // Output
  logic                         out_valid_r;
  logic                         out_late_r;

  // Scalers
  logic      [ NUM_SCALERS-1:0] scaler_event;
  logic      [   COUNTER_W-1:0] scaler_value    [NUM_SCALERS];
  logic                         mon_hit;
  logic      [   COUNTER_W-1:0] mon_value;
  logic      [    SCALER_W-1:0] mon_index;

  // Place every source at its index
  assign rel_slot = i_rel_frame[ACC_W-1:0];
  assign single_slot = i_single_frame[ACC_W-1:0];
  assign pair_slot = i_pair_frame[ACC_W-1:0];
  assign mc_slot = i_mc_frame[ACC_W-1:0];

  always_comb begin
    single_bits = '0;
    pair_bits   = '0;
    mc_bits     = '0;
    for (int inst = 0; inst < NUM_SINGLES; inst++) begin
      single_bits[i_single_top?SRC_SINGLE_TOP+inst : SRC_SINGLE_BOTTOM+inst] = i_single_fire[inst];
    end
    for (int inst = 0; inst < NUM_PAIRS; inst++) begin
      pair_bits[SRC_PAIR+inst] = i_pair_fire[inst];
    end
    mc_bits[SRC_LED]    = i_calib_fire.led;
    mc_bits[SRC_COSMIC] = i_calib_fire.cosmic;
    mc_bits[SRC_HODO]   = i_calib_fire.hodo;
    mc_bits[SRC_PULSER] = i_calib_fire.pulser;
    mc_bits[SRC_MULT]   = i_mult_fire;
  end

  // Open a slot at each release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < ACC_FRAMES; slot++) begin
        acc_released_r[slot] <= 1'b0;
      end
    end else if (i_rel_valid) begin
      acc_released_r[rel_slot] <= 1'b1;
    end
  end

  // Gather the sources of each open frame
  assign single_match = i_single_valid && (acc_tag_r[single_slot] == i_single_frame);
  assign pair_match = i_pair_valid && (acc_tag_r[pair_slot] == i_pair_frame);
  assign mc_match = i_mc_valid && (acc_tag_r[mc_slot] == i_mc_frame);

  always_ff @(posedge i_clk) begin
    if (i_rel_valid) begin
      acc_tag_r[rel_slot] <= i_rel_frame;
    end
    for (int slot = 0; slot < ACC_FRAMES; slot++) begin
      logic [NUM_SOURCES-1:0] bits;
      bits = '0;
      if (single_match && (single_slot == ACC_W'(slot))) begin
        bits = bits | single_bits;
      end
      if (pair_match && (pair_slot == ACC_W'(slot))) begin
        bits = bits | pair_bits;
      end
      if (mc_match && (mc_slot == ACC_W'(slot))) begin
        bits = bits | mc_bits;
      end
      if (i_rel_valid && (rel_slot == ACC_W'(slot))) begin
        acc_fire_r[slot] <= '0;
      end else if (bits != '0) begin
        acc_fire_r[slot] <= acc_fire_r[slot] | bits;
      end
    end
  end

  // Finalize the last 30 frames before a lowered ALIGN_DELAY one per release from the jump on,
  // which is T_F + 60 under the old value, because frame F + 30 is passed over or released early.
  // The pointer then skips the passed frames, so the first frame after the jump still finalizes
  // at the release of its F + 30.
  assign jump_now = i_rel_valid && started_r && (i_rel_frame != rel_last_r + 1'b1);
  assign jump_last = jump_now ? rel_last_r : jump_last_r;
  assign jump_next = jump_now ? i_rel_frame : jump_next_r;
  assign old_delay = jump_now ? ALIGN_W'(i_frame - rel_last_r - 1'b1) : jump_delay_r;
  assign before_jump = (jump_now || jump_pending_r) && !frame_after(ptr_r, jump_last);
  assign skip = due && before_jump && (ptr_r == jump_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_pending_r <= 1'b0;
    end else if (jump_now) begin
      jump_pending_r <= !skip;
    end else if (skip) begin
      jump_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (jump_now) begin
      jump_last_r  <= rel_last_r;
      jump_next_r  <= i_rel_frame;
      jump_delay_r <= old_delay;
    end
  end

  // Finalize in frame order
  assign rel_lag = i_rel_frame - ptr_r;
  assign last_lag = rel_last_r - ptr_r;
  assign scheduled = i_rel_valid && (rel_lag == FRAME_W'(WORD_READY_FRAMES));
  assign due = started_r && ((i_rel_valid && frame_reached(
      rel_lag, FRAME_W'(WORD_READY_FRAMES)
  )) || frame_reached(
      last_lag, FRAME_W'(WORD_READY_FRAMES)
  )) && (!before_jump || i_rel_valid);
  assign on_schedule = scheduled || before_jump;

  always_comb begin
    if (!started_r) begin
      ptr_nxt = i_sync_frame;
    end else if (skip) begin
      ptr_nxt = jump_next;
    end else begin
      ptr_nxt = ptr_r + FRAME_W'(due);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b0;
      ptr_r      <= '0;
      rel_last_r <= '0;
    end else begin
      if (i_rel_valid) begin
        started_r  <= 1'b1;
        rel_last_r <= i_rel_frame;
      end
      ptr_r <= ptr_nxt;
    end
  end

  // Read the slot of the next frame a cycle ahead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_released_r <= 1'b0;
    end else begin
      next_released_r <= acc_released_r[ptr_nxt[ACC_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    next_tag_r  <= acc_tag_r[ptr_nxt[ACC_W-1:0]];
    next_fire_r <= acc_fire_r[ptr_nxt[ACC_W-1:0]];
  end

  assign exists = due && next_released_r && (next_tag_r == ptr_r);

  // Arm the switch when the next frame to finalize is at or after C
  assign switch_now = due && switch_armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switched_r     <= 1'b0;
      switch_armed_r <= 1'b0;
    end else begin
      if (!i_commit_pending) begin
        switched_r <= 1'b0;
      end else if (switch_now) begin
        switched_r <= 1'b1;
      end
      switch_armed_r <= i_commit_pending && !switched_r && !switch_now && frame_reached(
          ptr_nxt, i_commit_frame
      );
    end
  end

  assign map_use      = switch_armed_r ? i_cfg.trig.map : map_r;
  assign prescale_use = switch_armed_r ? i_cfg.trig.prescale : prescale_r;
  assign latency_use  = switch_armed_r ? i_cfg.run.latency : latency_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bit_index = 0; bit_index < TRIG_BITS; bit_index++) begin
        map_r[bit_index] <= SRC_W'(SRC_NONE);
      end
      prescale_r <= '0;
      latency_r  <= LATENCY_W'(RESET_LATENCY);
    end else if (switch_now) begin
      map_r      <= i_cfg.trig.map;
      prescale_r <= i_cfg.trig.prescale;
      latency_r  <= i_cfg.run.latency;
    end
  end

  // Map the sources, where sources 17 and up read 0
  always_comb begin
    sources = SOURCE_SLOTS'(next_fire_r);
    for (int bit_index = 0; bit_index < TRIG_BITS; bit_index++) begin
      mapped[bit_index] = sources[map_use[bit_index]];
    end
  end

  // Prescale every bit
  always_comb begin
    for (int bit_index = 0; bit_index < TRIG_BITS; bit_index++) begin
      count_base[bit_index] = switch_armed_r ? '0 : count_r[bit_index];
      scaled[bit_index] = mapped[bit_index] && (prescale_use[bit_index] != '0)
          && ((count_base[bit_index] + PRESCALE_W'(1)) == prescale_use[bit_index]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bit_index = 0; bit_index < TRIG_BITS; bit_index++) begin
        count_r[bit_index] <= '0;
      end
    end else if (due) begin
      for (int bit_index = 0; bit_index < TRIG_BITS; bit_index++) begin
        if (!exists || !mapped[bit_index] || (prescale_use[bit_index] == '0)) begin
          count_r[bit_index] <= count_base[bit_index];
        end else if (scaled[bit_index]) begin
          count_r[bit_index] <= '0;
        end else begin
          count_r[bit_index] <= count_base[bit_index] + PRESCALE_W'(1);
        end
      end
    end
  end

  // Send late when the latency is shorter than the word-ready time. Outside a lowered jump the
  // delay in force at the release of F + 30 decides, so after a raise the last 30 frames before
  // the pause take the new delay, because their words are formed after it.
  assign word_delay = before_jump ? old_delay : i_align_delay;
  assign late = latency_use < (LATENCY_W'(word_delay) + LATENCY_W'(LATE_MARGIN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_valid_r <= 1'b0;
      late_wait_r <= 1'b0;
      late_go_r   <= 1'b0;
    end else begin
      fin_valid_r <= exists;
      late_wait_r <= exists && late && on_schedule;
      late_go_r   <= late_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (exists) begin
      fin_late_r  <= late;
      fin_frame_r <= ptr_r;
      fin_word_r  <= scaled;
    end
  end

  // Ring, written in phase 1 and read in phase 0
  tct_trig_ring u_ring (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_phase         (i_phase),
      .i_frame         (i_frame),
      .i_synced        (i_synced),
      .i_commit_pending(i_commit_pending),
      .i_commit_frame  (i_commit_frame),
      .i_new_latency   (i_cfg.run.latency),
      .i_fin_valid     (fin_valid_r),
      .i_fin_late      (fin_late_r),
      .i_fin_frame     (fin_frame_r),
      .i_fin_word      (fin_word_r),
      .o_load          (ontime_load),
      .o_load_frame    (load_frame),
      .o_bypass_hit    (bypass_hit),
      .o_ring_word     (ring_word)
  );

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_late_r  <= 1'b0;
    end else begin
      out_valid_r <= ontime_load || late_go_r;
      out_late_r  <= late_go_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_go_r || (ontime_load && bypass_hit)) begin
      o_trig_word  <= fin_word_r;
      o_trig_frame <= fin_frame_r;
    end else if (ontime_load) begin
      o_trig_word  <= ring_word;
      o_trig_frame <= load_frame;
    end
  end

  // Sources of every finalized frame, in the cycle in which the raw scalers count it, so that a
  // snapshot or clear divides the frames at the same point for both
  assign o_source_valid = exists && i_rst_n;
  assign o_source = sources[NUM_SOURCES-1:0];

  // The word follows the enable of its own cycle, and a word registered before reset stays in
  assign o_trig_valid = out_valid_r && i_out_enable && i_rst_n;
  assign o_trig_late = out_late_r;
  assign o_late_event = o_trig_valid && out_late_r;

  // Scalers
  always_comb begin
    for (int bit_index = 0; bit_index < TRIG_BITS; bit_index++) begin
      scaler_event[bit_index]           = exists && mapped[bit_index];
      scaler_event[TRIG_BITS+bit_index] = exists && scaled[bit_index];
    end
    scaler_event[LATE_SCALER] = o_late_event;
    scaler_event[SENT_SCALER] = o_trig_valid;
  end

  for (genvar index = 0; index < NUM_SCALERS; index++) begin : g_scaler
    tct_trig_scaler u_scaler (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_event   (scaler_event[index]),
        .i_snapshot(i_mon_snapshot),
        .i_clear   (i_mon_clear),
        .o_value   (scaler_value[index])
    );
  end

  // Decode the monitor address, 0x9000 + 4 * index
  assign mon_index = SCALER_W'((i_mon_addr - MON_TRIG_BASE) >> 2);
  assign mon_hit = (i_mon_addr[1:0] == 2'b00) && (i_mon_addr >= MON_TRIG_BASE)
      && (i_mon_addr < (MON_TRIG_BASE + APB_ADDR_W'(4 * NUM_SCALERS)));

  always_comb begin
    mon_value = '0;
    for (int index = 0; index < NUM_SCALERS; index++) begin
      if (mon_hit && (mon_index == SCALER_W'(index))) begin
        mon_value = scaler_value[index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mon_rdata <= '0;
    end else begin
      o_mon_rdata <= mon_value;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Last release jump. A lowered ALIGN_DELAY moves the last release past F + 29 of the frames
  // evaluated before the jump, whose sources still arrive on the old schedule.
  logic   jumped_r;
  frame_t jump_from_r;
  frame_t jump_to_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jumped_r <= 1'b0;
    end else if (i_rel_valid && started_r && (i_rel_frame != rel_last_r + 1'b1)) begin
      jumped_r    <= 1'b1;
      jump_from_r <= rel_last_r;
      jump_to_r   <= i_rel_frame;
    end
  end

  // A source of frame F arrives no later than the release of F + 29. The state goes in as
  // arguments, which are sampled.
  function automatic logic in_time(input frame_t frame, input frame_t last, input logic jumped,
                                   input frame_t from, input frame_t to);
    frame_t deadline;
    deadline = frame + FRAME_W'(WORD_READY_FRAMES - 1);
    return frame_after(
        deadline, last
    ) || (jumped && frame_after(
        deadline, from
    ) && frame_after(
        to - FRAME_W'(EVAL_OFFSET), frame
    ));
  endfunction

  a_first_release_is_sync :
  assert property (i_rel_valid && !started_r |-> (i_rel_frame == i_sync_frame) && i_synced);

  a_release_phase :
  assert property (i_rel_valid |-> !i_phase);

  a_release_in_order :
  assert property (i_rel_valid && started_r |-> frame_after(i_rel_frame, rel_last_r));

  a_single_slot_open :
  assert property (i_single_valid |-> acc_released_r[single_slot]
      && (acc_tag_r[single_slot] == i_single_frame));

  a_single_before_finalize :
  assert property (i_single_valid |-> in_time(
      i_single_frame, rel_last_r, jumped_r, jump_from_r, jump_to_r
  ));

  a_pair_slot_open :
  assert property (i_pair_valid |-> acc_released_r[pair_slot]
      && (acc_tag_r[pair_slot] == i_pair_frame));

  a_pair_before_finalize :
  assert property (i_pair_valid |-> in_time(
      i_pair_frame, rel_last_r, jumped_r, jump_from_r, jump_to_r
  ));

  a_mc_slot_open :
  assert property (i_mc_valid |-> acc_released_r[mc_slot] && (acc_tag_r[mc_slot] == i_mc_frame));

  a_mc_before_finalize :
  assert property (i_mc_valid |-> in_time(
      i_mc_frame, rel_last_r, jumped_r, jump_from_r, jump_to_r
  ));

  a_inputs_known :
  assert property (!$isunknown({i_single_valid, i_pair_valid, i_mc_valid}));


  a_released_frame_kept :
  assert property (i_rel_valid && acc_released_r[rel_slot] |-> frame_after(
      ptr_r, acc_tag_r[rel_slot]
  ));

  a_finalize_at_release :
  assert property (scheduled && started_r |-> due);

  a_finalize_in_order :
  assert property (due && !skip |=> ptr_r == $past(ptr_r) + FRAME_W'(1));

  a_skip_passed :
  assert property (skip |=> ptr_r == $past(jump_next));

  // The frames before a jump start exactly on their old schedule, and jumps are far apart
  a_jump_pointer :
  assert property (jump_now |-> (ptr_r == rel_last_r - FRAME_W'(WORD_READY_FRAMES - 1))
      && !jump_pending_r);

  a_late_on_schedule :
  assert property (exists && late |-> on_schedule);

  // Outside a lowered jump the word of F is formed in counter frame F + ALIGN_DELAY + 30, also
  // for the frames whose release of F + 30 a raise has paused
  a_formed_at_release :
  assert property (exists && !before_jump |-> !i_phase && (i_frame == ptr_r + FRAME_W'(
      i_align_delay
  ) + FRAME_W'(WORD_READY_FRAMES)));

  // An on-time word is formed before the counter frame in which it is due
  a_ontime_formed_before_due :
  assert property (exists && !late |-> frame_after(ptr_r + FRAME_W'(latency_use), i_frame));

  a_lag_bounded :
  assert property (started_r |-> !frame_reached(last_lag, FRAME_W'(ACC_FRAMES - 1)));

  a_one_ontime_per_frame :
  assert property (ontime_load |=> !ontime_load && out_valid_r && !out_late_r
      && (o_trig_frame == $past(
      load_frame
  )));

  a_ontime_phase :
  assert property (out_valid_r && !out_late_r |-> !i_phase);

  a_late_phase :
  assert property (out_valid_r && out_late_r |-> i_phase);

  a_late_word_kept :
  assert property (late_go_r |-> fin_valid_r || $past(fin_valid_r));

  a_output_known :
  assert property (!$isunknown({o_trig_valid, o_trig_late, o_late_event}));
`endif

endmodule

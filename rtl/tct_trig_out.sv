// Trigger word output

module tct_trig_out
  import tct_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_phase,
    input  frame_t                   i_frame,
    input  logic                     i_rel_valid,
    input  frame_t                   i_rel_frame,
    input  frame_t                   i_sync_frame,
    input  logic                     i_synced,
    input  logic   [    ALIGN_W-1:0] i_align_delay,
    input  logic                     i_single_valid,
    input  frame_t                   i_single_frame,
    input  logic                     i_single_top,
    input  logic   [NUM_SINGLES-1:0] i_single_fire,
    // Every unit takes the whole configuration and reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_commit_pending,
    input  frame_t                   i_commit_frame,
    input  logic                     i_out_enable,
    input  logic                     i_mon_snapshot,
    input  logic                     i_mon_clear,
    input  logic   [ APB_ADDR_W-1:0] i_mon_addr,
    output logic                     o_trig_valid,
    output logic   [  TRIG_BITS-1:0] o_trig_word,
    output frame_t                   o_trig_frame,
    output logic                     o_trig_late,
    output logic                     o_late_event,
    output logic   [ APB_DATA_W-1:0] o_mon_rdata
);

  // The gather window covers the word-ready delay plus the largest ALIGN_DELAY drop, whose
  // skipped releases make the finalize pointer fall behind and catch up one frame per cycle.
  localparam int ACC_SPAN = ALIGN_DELAY_MAX - ALIGN_DELAY_MIN + WORD_READY_FRAMES + 2;
  localparam int ACC_W = $clog2(ACC_SPAN);
  localparam int ACC_FRAMES = 1 << ACC_W;
  localparam int FIRE_W = 2 * NUM_SINGLES;
  localparam int RING_W = (TRIG_RING_FRAMES > 1) ? $clog2(TRIG_RING_FRAMES) : 1;
  localparam int ENTRY_W = FRAME_W + TRIG_BITS;
  localparam int SOURCE_SLOTS = 1 << SRC_W;
  localparam int LATE_MARGIN = WORD_READY_FRAMES + 1;
  localparam int NUM_SCALERS = 2 * TRIG_BITS + 2;
  localparam int LATE_SCALER = 2 * TRIG_BITS;
  localparam int SENT_SCALER = 2 * TRIG_BITS + 1;
  localparam int SCALER_W = $clog2(NUM_SCALERS);

  typedef logic [TRIG_BITS-1:0][SRC_W-1:0] map_t;
  typedef logic [TRIG_BITS-1:0][PRESCALE_W-1:0] prescale_t;

  function automatic logic frame_reached(input frame_t frame, input frame_t target);
    frame_t difference;
    difference = frame - target;
    return !difference[FRAME_W-1];
  endfunction

  function automatic logic frame_after(input frame_t frame, input frame_t target);
    return frame_reached(frame, target) && (frame != target);
  endfunction

  // Gather window
  logic                         acc_released_r    [      ACC_FRAMES];
  frame_t                       acc_tag_r         [      ACC_FRAMES];
  logic      [      FIRE_W-1:0] acc_fire_r        [      ACC_FRAMES];
  logic      [       ACC_W-1:0] rel_slot;
  logic      [       ACC_W-1:0] single_slot;
  logic      [      FIRE_W-1:0] single_bits;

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
  logic      [      FIRE_W-1:0] next_fire_r;
  logic                         exists;

  // Configuration
  logic                         switched_r;
  logic                         switch_armed_r;
  logic                         switch_now;
  map_t                         map_r;
  prescale_t                    prescale_r;
  logic      [   LATENCY_W-1:0] latency_r;
  logic      [   LATENCY_W-1:0] latency_prev_r;
  frame_t                       latency_frame_r;
  map_t                         map_use;
  prescale_t                    prescale_use;
  logic      [   LATENCY_W-1:0] latency_use;

  // Map and prescale
  logic      [SOURCE_SLOTS-1:0] sources;
  logic      [   TRIG_BITS-1:0] mapped;
  logic      [   TRIG_BITS-1:0] scaled;
  logic      [  PRESCALE_W-1:0] count_r           [       TRIG_BITS];
  logic      [  PRESCALE_W-1:0] count_base        [       TRIG_BITS];
  logic                         late;

  // Finalized word
  logic                         fin_valid_r;
  logic                         fin_late_r;
  frame_t                       fin_frame_r;
  logic      [   TRIG_BITS-1:0] fin_word_r;
  logic                         late_wait_r;
  logic                         late_go_r;

  // Ring
  logic                         ring_we;
  logic                         ring_re;
  logic      [      RING_W-1:0] ring_raddr;
  logic      [     ENTRY_W-1:0] ring_rdata;
  logic                         ring_written_r    [TRIG_RING_FRAMES];
  logic      [   LATENCY_W-1:0] read_latency;
  logic      [   LATENCY_W-1:0] read_latency_prev;
  logic                         read_pending;
  frame_t                       read_first_frame;
  frame_t                       read_new;
  frame_t                       read_old;
  logic                         read_is_new;
  frame_t                       read_frame;
  logic                         read_pending_r;
  frame_t                       read_frame_r;
  logic                         read_written_r;
  logic                         bypass_hit;
  logic                         ring_hit;
  logic                         ontime_load;
  logic                         sent_any_r;
  frame_t                       sent_last_r;

  // Output
  logic                         out_valid_r;
  logic                         out_late_r;

  // Scalers
  logic      [ NUM_SCALERS-1:0] scaler_event;
  logic      [   COUNTER_W-1:0] scaler_value      [     NUM_SCALERS];
  logic                         mon_hit;
  logic      [   COUNTER_W-1:0] mon_value;
  logic      [    SCALER_W-1:0] mon_index;

  // Open a slot at each release
  assign rel_slot = i_rel_frame[ACC_W-1:0];
  assign single_slot = i_single_frame[ACC_W-1:0];
  assign single_bits = i_single_top ? FIRE_W'(i_single_fire)
                                    : FIRE_W'({i_single_fire, NUM_SINGLES'(0)});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < ACC_FRAMES; slot++) begin
        acc_released_r[slot] <= 1'b0;
      end
    end else if (i_rel_valid) begin
      acc_released_r[rel_slot] <= 1'b1;
    end
  end

  // Gather the singles
  always_ff @(posedge i_clk) begin
    if (i_rel_valid) begin
      acc_tag_r[rel_slot]  <= i_rel_frame;
      acc_fire_r[rel_slot] <= '0;
    end
    if (i_single_valid && (acc_tag_r[single_slot] == i_single_frame)) begin
      acc_fire_r[single_slot] <= acc_fire_r[single_slot] | single_bits;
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
  ));
  assign ptr_nxt = started_r ? (ptr_r + FRAME_W'(due)) : i_sync_frame;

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
      prescale_r      <= '0;
      latency_r       <= LATENCY_W'(256);
      latency_prev_r  <= LATENCY_W'(256);
      latency_frame_r <= '0;
    end else if (switch_now) begin
      map_r           <= i_cfg.trig.map;
      prescale_r      <= i_cfg.trig.prescale;
      latency_r       <= i_cfg.run.latency;
      latency_prev_r  <= latency_r;
      latency_frame_r <= i_commit_frame;
    end
  end

  // Map the sources, where sources 17 and up read 0
  always_comb begin
    sources = '0;
    for (int inst = 0; inst < NUM_SINGLES; inst++) begin
      sources[SRC_SINGLE_TOP+inst]    = next_fire_r[inst];
      sources[SRC_SINGLE_BOTTOM+inst] = next_fire_r[NUM_SINGLES+inst];
    end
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

  // Send late when the latency is shorter than the word-ready time
  assign late = latency_use < (LATENCY_W'(i_align_delay) + LATENCY_W'(LATE_MARGIN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_valid_r <= 1'b0;
      late_wait_r <= 1'b0;
      late_go_r   <= 1'b0;
    end else begin
      fin_valid_r <= exists;
      late_wait_r <= exists && late && scheduled;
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

  // Write on-time words into the ring
  assign ring_we = fin_valid_r && !fin_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < TRIG_RING_FRAMES; slot++) begin
        ring_written_r[slot] <= 1'b0;
      end
    end else if (ring_we) begin
      ring_written_r[fin_frame_r[RING_W-1:0]] <= 1'b1;
    end
  end

  // Pick the frame due in the next phase 0, under the latency of its own frame. The pending
  // latency already counts before the switch, so that a lowered latency takes over at counter
  // frame C + LATENCY whatever the finalize timing.
  assign read_pending = i_commit_pending && !switched_r;
  assign read_latency = read_pending ? i_cfg.run.latency : latency_r;
  assign read_latency_prev = read_pending ? latency_r : latency_prev_r;
  assign read_first_frame = read_pending ? i_commit_frame : latency_frame_r;
  assign read_new = i_frame + FRAME_W'(1) - FRAME_W'(read_latency);
  assign read_old = i_frame + FRAME_W'(1) - FRAME_W'(read_latency_prev);
  assign read_is_new = frame_reached(read_new, read_first_frame);
  assign read_frame = read_is_new ? read_new : read_old;
  assign ring_re = i_synced && !i_phase && (read_is_new || !frame_reached(
      read_old, read_first_frame
  ));
  assign ring_raddr = read_frame[RING_W-1:0];

  tct_ram_1r1w #(
      .DEPTH(TRIG_RING_FRAMES),
      .WIDTH(ENTRY_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_we   (ring_we),
      .i_waddr(fin_frame_r[RING_W-1:0]),
      .i_wdata({fin_frame_r, fin_word_r}),
      .i_re   (ring_re),
      .i_raddr(ring_raddr),
      .o_rdata(ring_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      read_written_r <= 1'b0;
    end else begin
      read_pending_r <= ring_re;
      read_written_r <= ring_re && ring_written_r[ring_raddr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (ring_re) begin
      read_frame_r <= read_frame;
    end
  end

  // Take a word finalized one cycle before its read from the finalize register, because the ring
  // returns the old entry for a read in its write cycle
  assign bypass_hit = fin_valid_r && !fin_late_r && (fin_frame_r == read_frame_r);
  assign ring_hit = read_written_r && (ring_rdata[ENTRY_W-1:TRIG_BITS] == read_frame_r);
  assign ontime_load = read_pending_r && (bypass_hit || ring_hit) && (!sent_any_r || frame_after(
      read_frame_r, sent_last_r
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_any_r  <= 1'b0;
      sent_last_r <= '0;
    end else if (ontime_load) begin
      sent_any_r  <= 1'b1;
      sent_last_r <= read_frame_r;
    end
  end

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
      o_trig_word  <= ring_rdata[TRIG_BITS-1:0];
      o_trig_frame <= read_frame_r;
    end
  end

  // The word follows the enable of its own cycle
  assign o_trig_valid = out_valid_r && i_out_enable;
  assign o_trig_late  = out_late_r;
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

  default disable iff (!i_rst_n); a_first_release_is_sync :
  assert property (i_rel_valid && !started_r |-> (i_rel_frame == i_sync_frame) && i_synced);

  a_release_phase :
  assert property (i_rel_valid |-> !i_phase);

  a_release_in_order :
  assert property (i_rel_valid && started_r |-> frame_after(i_rel_frame, rel_last_r));

  a_single_slot_open :
  assert property (i_single_valid |-> acc_released_r[single_slot]
      && (acc_tag_r[single_slot] == i_single_frame));

  a_single_before_finalize :
  assert property (i_single_valid |-> frame_after(
      i_single_frame + FRAME_W'(WORD_READY_FRAMES - 1), rel_last_r
  ));

  a_released_frame_kept :
  assert property (i_rel_valid && acc_released_r[rel_slot] |-> frame_after(
      ptr_r, acc_tag_r[rel_slot]
  ));

  a_finalize_at_release :
  assert property (scheduled && started_r |-> due);

  a_finalize_in_order :
  assert property (due |=> ptr_r == $past(ptr_r) + FRAME_W'(1));

  a_lag_bounded :
  assert property (started_r |-> !frame_reached(last_lag, FRAME_W'(ACC_FRAMES - 1)));

  a_one_ontime_per_frame :
  assert property (ontime_load |=> !ontime_load && out_valid_r && !out_late_r
      && (o_trig_frame == $past(
      read_frame_r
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

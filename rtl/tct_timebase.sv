// Frame time base

module tct_timebase
  import tct_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_sync_valid,
    input  frame_t                  i_sync_frame,
    // Only the alignment delay is used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                    i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    i_commit_pending,
    input  frame_t                  i_commit_frame,
    input  logic                    i_mon_snapshot,
    input  logic                    i_mon_clear,
    input  logic   [APB_ADDR_W-1:0] i_mon_addr,
    output logic                    o_phase,
    output frame_t                  o_frame,
    output logic                    o_synced,
    output frame_t                  o_sync_frame,
    output logic                    o_sync_mismatch,
    output logic                    o_rel_valid,
    output frame_t                  o_rel_frame,
    output frame_t                  o_rel_next,
    output frame_t                  o_plan_open,
    output logic                    o_realign,
    output logic   [   ALIGN_W-1:0] o_align_delay,
    output logic   [APB_DATA_W-1:0] o_mon_rdata
);

  localparam logic [ALIGN_W-1:0] ALIGN_DELAY_RESET = ALIGN_W'(48);

  // Releases are planned this many cycles ahead, so that the link checkers see the release pointer
  // as it will stand when a record reaches the link buffer
  localparam int PLAN_LEAD = LINK_WRITE_CYCLES;
  localparam int PLAN_FRAMES = PLAN_LEAD / 2;
  localparam logic [APB_ADDR_W-1:0] MON_SYNC_MISMATCH = MON_TIMEBASE_BASE;
  localparam logic [APB_ADDR_W-1:0] MON_RELEASED = MON_TIMEBASE_BASE + APB_ADDR_W'(4);

  logic                    phase_r;
  logic                    phase_nxt;
  frame_t                  frame_r;
  frame_t                  frame_nxt;
  logic                    synced_r;
  logic                    synced_nxt;
  frame_t                  sync_frame_r;
  frame_t                  sync_frame_nxt;
  logic                    rel_valid_r;
  logic                    rel_valid_nxt;
  frame_t                  rel_frame_r;
  frame_t                  rel_frame_nxt;
  frame_t                  rel_next_r;
  frame_t                  rel_next_nxt;
  logic   [   ALIGN_W-1:0] align_delay_r;
  logic   [   ALIGN_W-1:0] align_delay_nxt;
  logic                    plan_valid_r;
  logic                    plan_valid_nxt;
  frame_t                  plan_frame_r;
  frame_t                  plan_frame_nxt;
  frame_t                  plan_next_r;
  frame_t                  plan_next_nxt;
  logic   [   ALIGN_W-1:0] plan_align_r;
  logic   [   ALIGN_W-1:0] plan_align_nxt;
  logic                    realign_r;
  logic                    realign_nxt;
  logic   [ PLAN_LEAD-2:0] lead_valid_r;
  frame_t [ PLAN_LEAD-2:0] lead_frame_r;
  logic   [ COUNTER_W-1:0] mismatch_count_r;
  logic   [ COUNTER_W-1:0] mismatch_count_nxt;
  logic   [ COUNTER_W-1:0] mismatch_snap_r;
  logic   [ COUNTER_W-1:0] released_count_r;
  logic   [ COUNTER_W-1:0] released_count_nxt;
  logic   [ COUNTER_W-1:0] released_snap_r;
  logic   [APB_DATA_W-1:0] mon_rdata_r;
  logic   [APB_DATA_W-1:0] mon_rdata_nxt;

  logic                    sync_valid_r;
  frame_t                  sync_number_r;
  logic                    sync_taken;
  logic                    sync_mismatch;
  logic                    phase_now;
  frame_t                  frame_now;
  logic                    synced_now;
  frame_t                  sync_frame_now;
  frame_t                  plan_next_now;
  frame_t                  rel_next_now;
  logic   [ COUNTER_W-1:0] mismatch_count_inc;
  frame_t                  due_frame;
  frame_t                  due_ahead;
  frame_t                  commit_gap;
  logic                    commit_due;
  frame_t                  plan_commit_gap;
  logic                    plan_commit_due;

  // Register the sync inputs at the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_valid_r <= 1'b0;
    end else begin
      sync_valid_r <= i_sync_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sync_number_r <= i_sync_frame;
  end

  // Classify the pulse one cycle after the pin. The registers have stepped once since, so a pulse
  // that matches finds phase 1 of its own frame.
  assign sync_taken = sync_valid_r && !synced_r;
  assign sync_mismatch = sync_valid_r && synced_r && (!phase_r || (frame_r != sync_number_r));

  // Show the state as it stands had the pulse been taken at the pin. In the cycle after the first
  // pulse the registers still hold the unsynchronized count, which is replaced by phase 1 of S.
  assign phase_now = sync_taken || phase_r;
  assign frame_now = sync_taken ? sync_number_r : frame_r;
  assign synced_now = sync_taken || synced_r;
  assign sync_frame_now = sync_taken ? sync_number_r : sync_frame_r;
  assign plan_next_now = sync_taken ? sync_number_r : plan_next_r;
  assign rel_next_now = sync_taken ? sync_number_r : rel_next_r;

  // Find the frame due at the phase 0 that comes PLAN_LEAD cycles after the next one
  assign due_frame = frame_now + FRAME_W'(1 + PLAN_FRAMES) - FRAME_W'(plan_align_r);
  assign due_ahead = due_frame - plan_next_now;

  // Take the new delay with the release of frame C or a later one, in the plan and at the release
  assign plan_commit_gap = plan_frame_r - i_commit_frame;
  assign plan_commit_due = plan_valid_r && i_commit_pending && !plan_commit_gap[FRAME_W-1];
  assign commit_gap = rel_frame_r - i_commit_frame;
  assign commit_due = rel_valid_r && i_commit_pending && !commit_gap[FRAME_W-1];

  // Compute the next state
  always_comb begin
    phase_nxt = !phase_now;
    frame_nxt = phase_now ? frame_now + FRAME_W'(1) : frame_now;
    synced_nxt = synced_now;
    sync_frame_nxt = sync_frame_now;
    plan_valid_nxt = 1'b0;
    plan_frame_nxt = plan_frame_r;
    plan_next_nxt = plan_next_now;
    plan_align_nxt = plan_align_r;
    realign_nxt = 1'b0;
    rel_valid_nxt = lead_valid_r[PLAN_LEAD-2];
    rel_frame_nxt = rel_frame_r;
    rel_next_nxt = rel_next_now;
    align_delay_nxt = align_delay_r;

    // Plan at most one release per frame period. A raised delay pauses releases and a lowered one
    // passes frames, which are never released.
    if (synced_now && phase_now && !due_ahead[FRAME_W-1]) begin
      plan_valid_nxt = 1'b1;
      plan_frame_nxt = due_frame;
      plan_next_nxt  = due_frame;
    end

    if (plan_valid_r) begin
      plan_next_nxt = plan_frame_r + FRAME_W'(1);
    end

    if (plan_commit_due) begin
      plan_align_nxt = i_cfg.run.align_delay;
      realign_nxt = i_cfg.run.align_delay != plan_align_r;
    end

    // Release the planned frame PLAN_LEAD cycles later
    if (lead_valid_r[PLAN_LEAD-2]) begin
      rel_frame_nxt = lead_frame_r[PLAN_LEAD-2];
      rel_next_nxt  = lead_frame_r[PLAN_LEAD-2];
    end

    if (rel_valid_r) begin
      rel_next_nxt = rel_frame_r + FRAME_W'(1);
    end

    if (commit_due) begin
      align_delay_nxt = i_cfg.run.align_delay;
    end
  end

  // Count monitor events. A mismatch is seen one cycle after its pulse, so the register lags the
  // count by that event. A clear in that cycle discards it and a snapshot adds it back, as they
  // would with the pulse counted in its own cycle.
  always_comb begin
    mismatch_count_inc = mismatch_count_r + COUNTER_W'(sync_mismatch);
    mismatch_count_nxt = i_mon_clear ? '0 : mismatch_count_inc;
    released_count_nxt = (i_mon_clear ? '0 : released_count_r) + COUNTER_W'(rel_valid_r);
  end

  // Read the monitor snapshot
  always_comb begin
    unique case (i_mon_addr)
      MON_SYNC_MISMATCH: mon_rdata_nxt = mismatch_snap_r;
      MON_RELEASED: mon_rdata_nxt = released_snap_r;
      default: mon_rdata_nxt = '0;
    endcase
  end

  // Update the registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
      frame_r <= '0;
      synced_r <= 1'b0;
      sync_frame_r <= '0;
      plan_valid_r <= 1'b0;
      plan_frame_r <= '0;
      plan_next_r <= '0;
      plan_align_r <= ALIGN_DELAY_RESET;
      realign_r <= 1'b0;
      lead_valid_r <= '0;
      lead_frame_r <= '0;
      rel_valid_r <= 1'b0;
      rel_frame_r <= '0;
      rel_next_r <= '0;
      align_delay_r <= ALIGN_DELAY_RESET;
      mismatch_count_r <= '0;
      mismatch_snap_r <= '0;
      released_count_r <= '0;
      released_snap_r <= '0;
      mon_rdata_r <= '0;
    end else begin
      phase_r <= phase_nxt;
      frame_r <= frame_nxt;
      synced_r <= synced_nxt;
      sync_frame_r <= sync_frame_nxt;
      plan_valid_r <= plan_valid_nxt;
      plan_frame_r <= plan_frame_nxt;
      plan_next_r <= plan_next_nxt;
      plan_align_r <= plan_align_nxt;
      realign_r <= realign_nxt;
      lead_valid_r <= {lead_valid_r[PLAN_LEAD-3:0], plan_valid_r};
      lead_frame_r <= {lead_frame_r[PLAN_LEAD-3:0], plan_frame_r};
      rel_valid_r <= rel_valid_nxt;
      rel_frame_r <= rel_frame_nxt;
      rel_next_r <= rel_next_nxt;
      align_delay_r <= align_delay_nxt;
      mismatch_count_r <= mismatch_count_nxt;
      released_count_r <= released_count_nxt;
      mon_rdata_r <= mon_rdata_nxt;
      if (i_mon_snapshot) begin
        mismatch_snap_r <= mismatch_count_inc;
        released_snap_r <= released_count_r;
      end
    end
  end

  // Drive the outputs
  assign o_phase = phase_now;
  assign o_frame = frame_now;
  assign o_synced = synced_now;
  assign o_sync_frame = sync_frame_now;
  assign o_sync_mismatch = sync_mismatch;
  assign o_rel_valid = rel_valid_r;
  assign o_rel_frame = rel_frame_r;
  assign o_rel_next = rel_next_now;
  assign o_plan_open = sync_taken ? sync_number_r : plan_next_r + FRAME_W'(plan_valid_r);
  assign o_realign = realign_r;
  assign o_align_delay = align_delay_r;
  assign o_mon_rdata = mon_rdata_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Releases fall in phase 0 and only after sync
  a_release_phase :
  assert property (rel_valid_r |-> !phase_r && synced_r);

  a_release_spacing :
  assert property (rel_valid_r |=> !rel_valid_r);

  // The released frame is the counter less the active delay
  a_release_time :
  assert property (rel_valid_r |-> rel_frame_r == frame_r - FRAME_W'(align_delay_r));

  a_release_next :
  assert property (rel_valid_r |-> rel_next_r == rel_frame_r);

  a_release_after :
  assert property (rel_valid_r |=> rel_next_r == $past(rel_frame_r) + FRAME_W'(1));

  // R never moves backwards
  a_next_monotonic :
  assert property (synced_r && $past(synced_r) |-> $signed(rel_next_r - $past(rel_next_r)) >= 0);

  a_sync_once :
  assert property (synced_r |=> synced_r && $stable(sync_frame_r));

  a_phase_toggle :
  assert property (synced_r |=> phase_r != $past(phase_r));

  a_counter_step :
  assert property (!i_mon_clear |=> released_count_r - $past(released_count_r) <= 1);

  // Every release was planned PLAN_LEAD cycles before, with the same frame
  a_release_planned :
  assert property (rel_valid_r |-> $past(
      plan_valid_r, PLAN_LEAD
  ) && ($past(
      plan_frame_r, PLAN_LEAD
  ) == rel_frame_r));

  // The plan and the releases use the same delay for every frame
  a_plan_delay :
  assert property (plan_valid_r |-> ##PLAN_LEAD rel_valid_r && (rel_frame_r == $past(
      plan_frame_r, PLAN_LEAD
  )));

  a_plan_spacing :
  assert property (plan_valid_r |=> !plan_valid_r);

  a_realign_at_plan :
  assert property (realign_r |-> $past(plan_valid_r));

  a_plan_lead_even :
  assert property (PLAN_LEAD % 2 == 0 && PLAN_FRAMES < ALIGN_DELAY_MIN);

  // The cycle of the first pulse at the pin is phase 0 of its frame
  a_sync_pin_phase :
  assert property (i_sync_valid && !o_synced |=> o_synced && o_phase && (o_frame == $past(
      i_sync_frame
  )) && (o_sync_frame == $past(
      i_sync_frame
  )));

  // A later pulse is compared with the time base of its own cycle at the pin
  a_sync_pin_mismatch :
  assert property (i_sync_valid && o_synced |=> o_sync_mismatch == ($past(
      o_phase
  ) || ($past(
      o_frame
  ) != $past(
      i_sync_frame
  ))));

  a_sync_pin_ignored :
  assert property (!i_sync_valid |=> !o_sync_mismatch && (o_synced == $past(o_synced)));
`endif

endmodule

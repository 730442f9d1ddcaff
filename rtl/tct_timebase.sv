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
    output logic   [   ALIGN_W-1:0] o_align_delay,
    output logic   [APB_DATA_W-1:0] o_mon_rdata
);

  localparam logic [ALIGN_W-1:0] ALIGN_DELAY_RESET = ALIGN_W'(48);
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
  logic                    mismatch_r;
  logic                    mismatch_nxt;
  logic                    rel_valid_r;
  logic                    rel_valid_nxt;
  frame_t                  rel_frame_r;
  frame_t                  rel_frame_nxt;
  frame_t                  rel_next_r;
  frame_t                  rel_next_nxt;
  logic   [   ALIGN_W-1:0] align_delay_r;
  logic   [   ALIGN_W-1:0] align_delay_nxt;
  logic   [ COUNTER_W-1:0] mismatch_count_r;
  logic   [ COUNTER_W-1:0] mismatch_count_nxt;
  logic   [ COUNTER_W-1:0] mismatch_snap_r;
  logic   [ COUNTER_W-1:0] released_count_r;
  logic   [ COUNTER_W-1:0] released_count_nxt;
  logic   [ COUNTER_W-1:0] released_snap_r;
  logic   [APB_DATA_W-1:0] mon_rdata_r;
  logic   [APB_DATA_W-1:0] mon_rdata_nxt;

  logic                    sync_taken;
  logic                    sync_mismatch;
  frame_t                  due_frame;
  frame_t                  due_ahead;
  frame_t                  commit_gap;
  logic                    commit_due;

  // Classify the sync pulse
  assign sync_taken = i_sync_valid && !synced_r;
  assign sync_mismatch = i_sync_valid && synced_r && (phase_r || (frame_r != i_sync_frame));

  // Find the frame due at the next phase 0
  assign due_frame = frame_r + FRAME_W'(1) - FRAME_W'(align_delay_r);
  assign due_ahead = due_frame - rel_next_r;

  // Take the new delay with the release of frame C or a later one
  assign commit_gap = rel_frame_r - i_commit_frame;
  assign commit_due = rel_valid_r && i_commit_pending && !commit_gap[FRAME_W-1];

  // Compute the next state
  always_comb begin
    phase_nxt = !phase_r;
    frame_nxt = phase_r ? frame_r + FRAME_W'(1) : frame_r;
    synced_nxt = synced_r;
    sync_frame_nxt = sync_frame_r;
    mismatch_nxt = sync_mismatch;
    rel_valid_nxt = 1'b0;
    rel_frame_nxt = rel_frame_r;
    rel_next_nxt = rel_next_r;
    align_delay_nxt = align_delay_r;

    // The sync cycle is phase 0 of frame S
    if (sync_taken) begin
      phase_nxt = 1'b1;
      frame_nxt = i_sync_frame;
      synced_nxt = 1'b1;
      sync_frame_nxt = i_sync_frame;
      rel_next_nxt = i_sync_frame;
    end

    // Release at most one frame per frame period. A raised delay pauses releases and a lowered
    // one passes frames, which are never released.
    if (synced_r && phase_r && !due_ahead[FRAME_W-1]) begin
      rel_valid_nxt = 1'b1;
      rel_frame_nxt = due_frame;
      rel_next_nxt  = due_frame;
    end

    if (rel_valid_r) begin
      rel_next_nxt = rel_frame_r + FRAME_W'(1);
    end

    if (commit_due) begin
      align_delay_nxt = i_cfg.run.align_delay;
    end
  end

  // Count monitor events
  always_comb begin
    mismatch_count_nxt = (i_mon_clear ? '0 : mismatch_count_r) + COUNTER_W'(sync_mismatch);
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
      mismatch_r <= 1'b0;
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
      mismatch_r <= mismatch_nxt;
      rel_valid_r <= rel_valid_nxt;
      rel_frame_r <= rel_frame_nxt;
      rel_next_r <= rel_next_nxt;
      align_delay_r <= align_delay_nxt;
      mismatch_count_r <= mismatch_count_nxt;
      released_count_r <= released_count_nxt;
      mon_rdata_r <= mon_rdata_nxt;
      if (i_mon_snapshot) begin
        mismatch_snap_r <= mismatch_count_r;
        released_snap_r <= released_count_r;
      end
    end
  end

  // Drive the outputs
  assign o_phase = phase_r;
  assign o_frame = frame_r;
  assign o_synced = synced_r;
  assign o_sync_frame = sync_frame_r;
  assign o_sync_mismatch = mismatch_r;
  assign o_rel_valid = rel_valid_r;
  assign o_rel_frame = rel_frame_r;
  assign o_rel_next = rel_next_r;
  assign o_align_delay = align_delay_r;
  assign o_mon_rdata = mon_rdata_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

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
`endif

endmodule

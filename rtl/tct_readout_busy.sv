// Readout busy

module tct_readout_busy
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Accepts
    input  logic i_take,
    input  logic i_queue_busy,
    output logic o_busy,

    // Event stream
    input logic i_axis_tvalid,
    input logic i_axis_tready,
    input logic i_axis_tlast,

    // Active window and run settings
    input logic     [    WINDOW_W-1:0] i_before,
    input logic     [    WINDOW_W-1:0] i_after,
    input logic     [WORD_LIMIT_W-1:0] i_word_limit,
    input cfg_run_t                    i_cfg_run,
    input logic                        i_cfg_capture,
    input logic                        i_cfg_switch,

    // Frame counter and the frame of the accept
    input frame_t i_frame,
    input frame_t i_take_frame,

    // verilator lint_off UNUSEDSIGNAL
    // Only the assertions read the lost flag, the writer and the commit state.
    input logic   i_axis_lost,
    input logic   i_written_valid,
    input frame_t i_written_frame,
    input logic   i_cfg_pending
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int BOUND_W = 18;
  localparam int LIMIT_W = BOUND_W + 2;
  localparam int OUTSTANDING_W = L1A_COUNT_W + 2;
  localparam int WINDOW_WORDS_W = WORD_LIMIT_W + 1;
  localparam int FRAMES_W = FRAME_W + 2;

  // Frame of a record number at full load, by a reciprocal that is exact over every word limit
  localparam int RECIPROCAL_SHIFT = WORD_LIMIT_W + $clog2(FRAME_WORDS);
  localparam int RECIPROCAL = ((1 << RECIPROCAL_SHIFT) + FRAME_WORDS - 1) / FRAME_WORDS;
  localparam int RECIPROCAL_W = $clog2(RECIPROCAL + 1);
  localparam int QUOTIENT_W = WORD_LIMIT_W + RECIPROCAL_W;

  typedef logic [BOUND_W-1:0] bound_t;
  typedef logic signed [LIMIT_W-1:0] limit_t;
  typedef logic signed [FRAMES_W-1:0] frames_t;

  // Window size, in frames and words
  typedef struct packed {
    logic [WINDOW_FRAMES_W-1:0] frames;
    logic [WINDOW_WORDS_W-1:0]  words;
    logic [WORD_LIMIT_W-1:0]    limit_frame;
    frames_t                    deadline_frames;
    frames_t                    wait_frames;
  } window_t;

  // Event and frame bounds and deadline in cycles, and the wait offset in frames
  typedef struct packed {
    bound_t  event_bound;
    bound_t  frame_bound;
    limit_t  deadline;
    frames_t wait_frames;
  } bounds_t;

  // Limits that the drain bound is compared with
  typedef struct packed {
    limit_t limit;
    limit_t limit_next;
    limit_t limit_take;
    limit_t limit_take_next;
    frames_t wait_frames;
    bound_t event_bound;
    logic zero_busy;
    logic zero_take_busy;
  } limits_t;

  function automatic window_t window_of(
      logic [WINDOW_W-1:0] before_frames, logic [WINDOW_W-1:0] after_frames,
      logic [WORD_LIMIT_W-1:0] word_limit, logic [ALIGN_W-1:0] align_delay,
      logic [LATENCY_W-1:0] latency);
    window_t                      window;
    logic    [WINDOW_WORDS_W-1:0] words;
    logic    [  WORD_LIMIT_W-1:0] last_word;
    logic    [    QUOTIENT_W-1:0] quotient;
    window.frames = WINDOW_FRAMES_W'(before_frames) + WINDOW_FRAMES_W'(after_frames) + 1'b1;
    words = WINDOW_WORDS_W'(FRAME_WORDS) * WINDOW_WORDS_W'(window.frames);
    window.words = (words < WINDOW_WORDS_W'(word_limit)) ? words : WINDOW_WORDS_W'(word_limit);

    // Find the frame of the last record allowed, counting from 0
    last_word = (word_limit == '0) ? '0 : word_limit - 1'b1;
    quotient = QUOTIENT_W'(last_word) * QUOTIENT_W'(RECIPROCAL);
    window.limit_frame = WORD_LIMIT_W'(quotient >> RECIPROCAL_SHIFT);
    window.deadline_frames = frames_t'(INDEX_FRAMES + WORD_READY_FRAMES - L1A_LATE_FRAMES) +
        frames_t'(align_delay) - frames_t'(latency) - frames_t'(before_frames);
    window.wait_frames = frames_t'(WORD_READY_FRAMES) + frames_t'(after_frames) +
        frames_t'(align_delay);
    return window;
  endfunction

  function automatic bounds_t bounds_of(window_t window);
    bounds_t                       bounds;
    logic    [WINDOW_FRAMES_W-1:0] last_frame;
    logic    [WINDOW_FRAMES_W-1:0] binding_frame;
    bounds.event_bound = bound_t'(window.words) + bound_t'(window.frames) +
        bound_t'(MASK_WORDS + 2 + BUSY_EVENT_GAPS);

    // Take the frame bound at the window frame that holds the last record allowed
    last_frame = window.frames - 1'b1;
    binding_frame = (WORD_LIMIT_W'(last_frame) < window.limit_frame) ? last_frame :
        WINDOW_FRAMES_W'(window.limit_frame);
    bounds.frame_bound = bound_t'(window.words) - bound_t'(binding_frame) +
        bound_t'(2 + BUSY_EVENT_GAPS);
    bounds.deadline = 2 * limit_t'(window.deadline_frames) - limit_t'(BUSY_MARGIN);
    bounds.wait_frames = window.wait_frames;
    return bounds;
  endfunction

  function automatic limits_t limits_of(bounds_t bounds);
    limits_t limits;
    limits.limit = bounds.deadline - limit_t'(bounds.frame_bound);
    limits.limit_next = bounds.deadline - limit_t'(bounds.frame_bound) + limit_t'(1);
    limits.limit_take = bounds.deadline - limit_t'(bounds.frame_bound) -
        limit_t'(bounds.event_bound);
    limits.limit_take_next = bounds.deadline - limit_t'(bounds.frame_bound) -
        limit_t'(bounds.event_bound) + limit_t'(1);
    limits.wait_frames = bounds.wait_frames;
    limits.event_bound = bounds.event_bound;
    limits.zero_busy = bounds.deadline < limit_t'(bounds.frame_bound);
    limits.zero_take_busy = bounds.deadline <
        limit_t'(bounds.frame_bound) + limit_t'(bounds.event_bound);
    return limits;
  endfunction

  // Bounds of the reset settings, so that an accept in the first cycle after reset is counted
  localparam window_t RESET_WINDOW = window_of(
      WINDOW_W'(RESET_BEFORE),
      WINDOW_W'(RESET_AFTER),
      WORD_LIMIT_W'(RESET_WORD_LIMIT),
      ALIGN_W'(RESET_ALIGN_DELAY),
      LATENCY_W'(RESET_LATENCY)
  );
  localparam bounds_t RESET_BOUNDS = bounds_of(RESET_WINDOW);
  localparam limits_t RESET_LIMITS = limits_of(RESET_BOUNDS);

  // Run settings, staged with the readout fields
  cfg_run_t                     staged_run_r;
  logic     [      ALIGN_W-1:0] align_delay_r;
  logic     [    LATENCY_W-1:0] latency_r;

  // Bounds of the settings in force, three cycles after a switch
  window_t                      window_r;
  bounds_t                      bounds_r;
  limits_t                      limits_r;

  // Drain bound
  bound_t                       drain_r;
  bound_t                       drain_nxt;
  bound_t                       drain_held;
  bound_t                       drain_less;
  bound_t                       drain_event;
  bound_t                       drain_less_event;
  logic                         drain_full;
  logic     [OUTSTANDING_W-1:0] outstanding_r;
  logic     [OUTSTANDING_W-1:0] outstanding_left;
  logic                         trailer_sent;
  logic                         stall;
  logic                         drained;
  logic                         window_busy_r;
  logic                         window_busy_nxt;
  logic                         busy_held;
  logic                         busy_taken;

  // Wait bound of the accept taken now
  frame_t                       take_lead;
  limit_t                       take_wait_cycles;
  bound_t                       take_wait;
  bound_t                       take_event;
  logic                         take_wait_busy;

  // Hold after a switch
  logic     [              1:0] switch_age_r;
  logic                         settling;
  logic                         hold_r;
  logic                         hold_nxt;

  // Stage the run settings with the readout fields
  always_ff @(posedge i_clk) begin
    if (i_cfg_capture) begin
      staged_run_r <= i_cfg_run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_delay_r <= ALIGN_W'(RESET_ALIGN_DELAY);
      latency_r <= LATENCY_W'(RESET_LATENCY);
    end else if (i_cfg_switch) begin
      align_delay_r <= staged_run_r.align_delay;
      latency_r <= staged_run_r.latency;
    end
  end

  // Work out the bounds in three steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= RESET_WINDOW;
      bounds_r <= RESET_BOUNDS;
      limits_r <= RESET_LIMITS;
    end else begin
      window_r <= window_of(i_before, i_after, i_word_limit, align_delay_r, latency_r);
      bounds_r <= bounds_of(window_r);
      limits_r <= limits_of(bounds_r);
    end
  end

  // Follow the events still to send
  assign trailer_sent = i_axis_tvalid && i_axis_tready && i_axis_tlast;
  assign stall = i_axis_tvalid && !i_axis_tready;
  assign outstanding_left = outstanding_r - OUTSTANDING_W'(trailer_sent);
  assign drained = outstanding_left == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_left + OUTSTANDING_W'(i_take);
    end
  end

  // Work out the wait bound from the accept's own frame. The difference is taken modulo the
  // frame counter, so a frame more than half the counter range ahead counts as behind.
  assign take_lead = i_take_frame - i_frame;
  assign take_wait_cycles = 2 * (limit_t'(signed'(take_lead)) + limit_t'(limits_r.wait_frames)) +
      limit_t'(BUSY_MARGIN);
  assign take_wait = take_wait_cycles[LIMIT_W-1] ? '0 : bound_t'(take_wait_cycles);
  assign take_event = take_wait + limits_r.event_bound;
  assign take_wait_busy = take_wait_cycles > limits_r.limit_take;

  // Count the drain bound down, and add an event at each accept. The drain bound is compared with
  // limits worked out ahead, so the stream drives only the muxes below. An idle readout clears the
  // window term whatever the limits, so a window too long for the frame bound still lets one
  // event through at a time.
  assign drain_less = (drain_r == '0) ? '0 : drain_r - 1'b1;
  assign drain_full = drain_r[BOUND_W-1];
  assign drain_event = (drain_r >= take_wait) ? drain_r + limits_r.event_bound : take_event;
  assign drain_less_event = (drain_r > take_wait) ? drain_r - 1'b1 + limits_r.event_bound :
      take_event;

  always_comb begin
    if (drained) begin
      drain_held = '0;
      busy_held  = 1'b0;
      busy_taken = limits_r.zero_take_busy || take_wait_busy;
    end else if (stall) begin
      drain_held = drain_r;
      busy_held  = limit_t'(drain_r) > limits_r.limit;
      busy_taken = limit_t'(drain_r) > limits_r.limit_take || take_wait_busy;
    end else begin
      drain_held = drain_less;
      busy_held = (drain_r == '0) ? limits_r.zero_busy : limit_t'(drain_r) > limits_r.limit_next;
      busy_taken = ((drain_r == '0) ? limits_r.zero_take_busy :
          limit_t'(drain_r) > limits_r.limit_take_next) || take_wait_busy;
    end

    drain_nxt = drain_held;
    window_busy_nxt = busy_held;
    if (i_take) begin
      window_busy_nxt = busy_taken;
      if (drained) begin
        drain_nxt = take_event;
      end else if (drain_full) begin
        // Add no event to a bound that has reached its top bit, far above any deadline, so it never
        // wraps
        drain_nxt = drain_held;
      end else if (stall) begin
        drain_nxt = drain_event;
      end else begin
        drain_nxt = drain_less_event;
      end
    end
  end

  // Hold busy from a switch until the bounds have settled and every event accepted up to then
  // has left. Those events were counted with the old event bound but start with the new window.
  assign settling = i_cfg_switch || switch_age_r != '0;
  assign hold_nxt = settling || (hold_r && !(drained && !i_take));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_age_r <= '0;
      hold_r <= 1'b0;
    end else begin
      if (i_cfg_switch) begin
        switch_age_r <= 2'd3;
      end else if (switch_age_r != '0) begin
        switch_age_r <= switch_age_r - 1'b1;
      end
      hold_r <= hold_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
      window_busy_r <= 1'b0;
    end else begin
      drain_r <= drain_nxt;
      window_busy_r <= (window_busy_nxt || hold_nxt) && BUSY_WINDOW_TERM;
    end
  end

  assign o_busy = i_queue_busy || window_busy_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Bounds settle a few cycles after a switch
  logic [3:0] settle_count_r;
  logic       settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg_switch) begin
      settle_count_r <= '0;
    end else if (!settled) begin
      settle_count_r <= settle_count_r + 1'b1;
    end
  end

  assign settled = settle_count_r == 4'hf;

  a_inputs_known :
  assert property (!$isunknown({i_take, i_axis_tvalid, i_axis_tready, i_cfg_switch}));

  a_outstanding_range :
  assert property (!(trailer_sent && outstanding_r == '0) && int'(outstanding_r) <= L1A_DEPTH + 8);

  // Registered decision matches the bound it stands for
  int drain_need;

  assign drain_need = int'(drain_r) + int'(bounds_r.frame_bound);

  a_busy_matches_bound :
  assert property (settled |-> window_busy_r == (BUSY_WINDOW_TERM &&
      (hold_r || (outstanding_r != '0 && drain_need > int'(bounds_r.deadline)))));

  // Frame bound against every window frame at full load
  int frame_need;

  always_comb begin
    frame_need = 0;
    for (int k = 0; k < int'(window_r.frames); k++) begin
      int words;
      words = FRAME_WORDS * (k + 1);
      if (words > int'(i_word_limit)) begin
        words = int'(i_word_limit);
      end
      if (words + k + 1 + 1 + BUSY_EVENT_GAPS - 2 * k > frame_need) begin
        frame_need = words + k + 1 + 1 + BUSY_EVENT_GAPS - 2 * k;
      end
    end
  end

  a_frame_bound :
  assert property (settled |-> int'(bounds_r.frame_bound) == $past(frame_need));

  // Count the accepted events apart from the drain logic
  int   pending_events_r;
  logic idle_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_events_r <= 0;
    end else begin
      pending_events_r <= pending_events_r + int'(i_take) - int'(trailer_sent);
    end
  end

  assign idle_now = (pending_events_r - int'(trailer_sent) == 0) && !i_take;

  // The window term falls in the cycle after an idle cycle, unless the switch hold is still set
  a_idle_window_low :
  assert property (idle_now && !i_cfg_switch && settle_count_r >= 4'd3 |=> !window_busy_r);

  // Checks of the window term, which the formal build leaves out
  if (BUSY_WINDOW_TERM) begin : g_window_checks
    // Accepts that the guarantee covers
    frame_t arrival_lag;
    frame_t window_first;
    frame_t written_from_r;
    frame_t last_written_r;
    logic   written_seen_r;
    frame_t written_step;
    frame_t written_lag;
    logic   take_legal;
    logic   take_covered;

    // Follow the run of frames written since reset or since the last frames a realignment skipped
    assign written_step = i_written_frame - last_written_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        written_seen_r <= 1'b0;
      end else if (i_written_valid) begin
        written_seen_r <= 1'b1;
        last_written_r <= i_written_frame;
        if (!written_seen_r || written_step > FRAME_W'(1)) begin
          written_from_r <= i_written_frame;
        end
      end
    end

    assign arrival_lag = i_frame - i_take_frame;
    assign window_first = i_take_frame - FRAME_W'(i_before);
    assign written_lag = window_first - written_from_r;
    assign take_legal = (int'(arrival_lag) >= int'(latency_r)) &&
        (int'(arrival_lag) <= int'(latency_r) + L1A_LATE_FRAMES);
    assign take_covered = take_legal && settled && !i_cfg_pending &&
        written_seen_r && !written_lag[FRAME_W-1] &&
        int'(bounds_r.frame_bound) <= int'(bounds_r.deadline);

    // Last record of the binding window frame of an accept taken now, less two cycles per frame,
    // and the rewrite of its first window frame
    int finish_cycles;
    int rewrite_cycles;

    assign finish_cycles = ((int'(drain_held) > int'(take_wait)) ? int'(drain_held) :
        int'(take_wait)) + int'(bounds_r.frame_bound);
    assign rewrite_cycles = int'(bounds_r.deadline) +
        2 * (int'(latency_r) + L1A_LATE_FRAMES - int'(arrival_lag));

    // Events taken outside the guarantee since the queue last drained
    logic uncovered_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        uncovered_r <= 1'b0;
      end else if (drained) begin
        uncovered_r <= i_cfg_pending || i_cfg_switch || (i_take && !take_covered);
      end else if (i_cfg_pending || i_cfg_switch || (i_take && !take_covered)) begin
        uncovered_r <= 1'b1;
      end
    end

    // Follow each accepted event to its trailer
    localparam int TRACK_DEPTH = 64;
    localparam int TRACK_W = $clog2(TRACK_DEPTH);

    logic [TRACK_DEPTH-1:0] track_covered_r;
    logic [TRACK_DEPTH-1:0][31:0] track_epoch_r;
    logic [TRACK_W-1:0] track_in_r;
    logic [TRACK_W-1:0] track_out_r;
    logic [31:0] epoch_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        track_in_r  <= '0;
        track_out_r <= '0;
        epoch_r     <= '0;
      end else begin
        if (stall || i_cfg_pending || i_cfg_switch) begin
          epoch_r <= epoch_r + 1'b1;
        end
        if (i_take) begin
          track_covered_r[track_in_r] <= !o_busy && take_covered;
          track_epoch_r[track_in_r] <= epoch_r;
          track_in_r <= track_in_r + 1'b1;
        end
        if (trailer_sent) begin
          track_out_r <= track_out_r + 1'b1;
        end
      end
    end

    // Every window frame of a covered accept taken while busy is low is read before its rewrite
    a_busy_premise :
    assert property (i_take && !o_busy && take_covered |-> finish_cycles <= rewrite_cycles);

    // The drain bound outlasts every event it counts, unless an accept it does not cover came in
    a_drain_bound :
    assert property (!uncovered_r && outstanding_r != '0 |-> drain_r != '0);

    // A covered accept taken while busy is low is sent whole while the stream flows
    a_covered_complete :
    assert property (trailer_sent && track_covered_r[track_out_r] &&
      (track_epoch_r[track_out_r] == epoch_r) |-> !i_axis_lost);

    c_window_busy :
    cover property (window_busy_r && !i_queue_busy);

    c_window_busy_falls :
    cover property (window_busy_r ##1 !window_busy_r);
  end
`endif

endmodule

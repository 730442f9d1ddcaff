// Trigger output unit test

module tb_tct_trig_out;
  import tct_pkg::*;
  import tct_trig_ref_pkg::*;

  localparam int MAX_REPORTS = 30;
  localparam int RESET_CYCLES = 4;
  localparam int QUIET_FRAMES = 8;
  localparam int MC_DELAY = 5;

  // ALIGN_DELAY and the frames it is raised by
  localparam int RAISE_STEPS[3][2] = '{'{48, 1}, '{40, 8}, '{ALIGN_DELAY_MIN, 40}};

  // Pairs arrive in the cycle of the release of frame F + 29, the latest that trig_out takes
  localparam int PAIR_DELAY = 2 * (WORD_READY_FRAMES - 1 - EVAL_OFFSET);

  typedef struct {
    frame_t                 frame;
    logic                   top;
    logic [NUM_SINGLES-1:0] fire;
  } single_in_t;

  typedef struct {
    frame_t               frame;
    logic [NUM_PAIRS-1:0] fire;
  } pair_in_t;

  typedef struct {
    frame_t      frame;
    logic        mult_fire;
    calib_fire_t calib_fire;
  } mc_in_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic phase = 1'b1;
  frame_t counter = '1;
  logic rel_valid = 1'b0;
  frame_t rel_frame = '0;
  frame_t sync_frame = '0;
  logic synced = 1'b0;
  logic [ALIGN_W-1:0] align_delay = ALIGN_W'(48);
  logic single_valid = 1'b0;
  frame_t single_frame = '0;
  logic single_top = 1'b0;
  logic [NUM_SINGLES-1:0] single_fire = '0;
  logic pair_valid = 1'b0;
  frame_t pair_frame = '0;
  logic [NUM_PAIRS-1:0] pair_fire = '0;
  logic mc_valid = 1'b0;
  frame_t mc_frame = '0;
  logic mult_fire = 1'b0;
  calib_fire_t calib_fire = '0;
  logic source_valid;
  logic [NUM_SOURCES-1:0] source;
  sources_t source_expect[$];
  int sources_checked = 0;
  cfg_t cfg = '0;
  logic commit_pending = 1'b0;
  frame_t commit_frame = '0;
  logic out_enable = 1'b0;
  logic mon_snapshot = 1'b0;
  logic mon_clear = 1'b0;
  logic [APB_ADDR_W-1:0] mon_addr = '0;
  logic trig_valid;
  logic [TRIG_BITS-1:0] trig_word;
  frame_t trig_frame;
  logic trig_late;
  logic late_event;
  logic [APB_DATA_W-1:0] mon_rdata;

  trig_ref model;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int reset_count = 0;
  frame_t next_release = '0;
  int single_delay = 9;
  logic sync_request = 1'b0;
  logic drop_request = 1'b0;
  int drop_value = 0;
  int catch_up_words = 0;
  frame_t sync_value = '0;
  single_in_t single_queue[longint];
  pair_in_t pair_queue[longint];
  mc_in_t mc_queue[longint];
  sources_t frame_sources[frame_t];
  logic released[frame_t];
  word_t expected[longint][$];
  logic commit_request = 1'b0;
  cfg_trig_t commit_trig;
  int commit_latency = 256;
  longint pending_clear_cycle = -1;
  int source_percent = 50;
  sources_t source_always = '0;
  logic quiet = 1'b0;
  frame_t quiet_start = '0;
  logic snapshot_request = 1'b0;
  logic clear_request = 1'b0;
  logic snapshot_previous = 1'b0;
  logic [APB_ADDR_W-1:0] mon_addr_previous = '0;
  logic strict_read = 1'b0;
  logic commit_hold = 1'b0;
  logic saved_enable = 1'b0;
  logic restore_enable = 1'b0;
  int late_events = 0;
  int late_words = 0;
  int words_sent = 0;
  int words_checked_bit[TRIG_BITS];
  logic first_word_seen = 1'b0;
  frame_t first_word_frame = '0;
  frame_t last_commit_frame = '0;
  logic raise_request = 1'b0;
  int raise_value = 0;
  longint raise_cycle = -1;
  int exit_count[frame_t];
  logic exit_late[frame_t];
  frame_t exit_counter[frame_t];
  logic exit_phase[frame_t];
  logic disabled[int];

  // Late, sent, a gap in the map, other units and the last raw scaler
  logic [APB_ADDR_W-1:0] mon_addr_list[6] = '{
      16'h9100,
      16'h9104,
      16'h9108,
      16'h9200,
      16'h9300,
      16'h907C
  };

  always #1 clk = ~clk;

  tct_trig_out u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_phase         (phase),
      .i_frame         (counter),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_sync_frame    (sync_frame),
      .i_synced        (synced),
      .i_align_delay   (align_delay),
      .i_single_valid  (single_valid),
      .i_single_frame  (single_frame),
      .i_single_top    (single_top),
      .i_single_fire   (single_fire),
      .i_pair_valid    (pair_valid),
      .i_pair_frame    (pair_frame),
      .i_pair_fire     (pair_fire),
      .i_mc_valid      (mc_valid),
      .i_mc_frame      (mc_frame),
      .i_mult_fire     (mult_fire),
      .i_calib_fire    (calib_fire),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_out_enable    (out_enable),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_trig_valid    (trig_valid),
      .o_trig_word     (trig_word),
      .o_trig_frame    (trig_frame),
      .o_trig_late     (trig_late),
      .o_late_event    (late_event),
      .o_source_valid  (source_valid),
      .o_source        (source),
      .o_mon_rdata     (mon_rdata)
  );

  // Count one check
  function automatic void check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("FAIL cycle %0d (counter %0d phase %0d): %s", cycle, counter, phase, what);
      end
    end
  endfunction

  // Format a frame offset with its sign. The + flag of %d is not standard and Verilator refuses it.
  function automatic string signed_text(int value);
    return (value < 0) ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  function automatic cfg_t random_cfg();
    logic [$bits(cfg_t)+31:0] noise;
    for (int i = 0; i < $bits(cfg_t); i += 32) begin
      noise[i+:32] = $urandom();
    end
    return cfg_t'(noise[$bits(cfg_t)-1:0]);
  endfunction

  function automatic sources_t make_sources();
    sources_t sources;
    sources = '0;
    if (quiet) return sources;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      sources[i] = source_always[i] || ($urandom_range(99, 0) < source_percent);
    end

    // Sources of instances that the build lacks stay 0
    for (int i = NUM_SINGLES; i < 4; i++) begin
      sources[SRC_SINGLE_TOP+i] = 1'b0;
      sources[SRC_SINGLE_BOTTOM+i] = 1'b0;
    end
    for (int i = NUM_PAIRS; i < 4; i++) begin
      sources[SRC_PAIR+i] = 1'b0;
    end
    return sources;
  endfunction

  function automatic void add_expected(longint leave, word_t word);
    expected[leave].push_back(word);
  endfunction

  // Release frame X: singles of X-4 are scheduled and the word of X-30 is finalized
  function automatic void on_release(frame_t frame);
    frame_t source_frame;
    frame_t final_frame;
    sources_t sources;
    single_in_t top_half;
    single_in_t bottom_half;
    released[frame] = 1'b1;

    // Schedule singles of frame X-4
    source_frame = frame_t'(frame - EVAL_OFFSET);
    sources = make_sources();
    frame_sources[source_frame] = sources;
    top_half.frame = source_frame;
    top_half.top = 1'b1;
    bottom_half.frame = source_frame;
    bottom_half.top = 1'b0;
    for (int i = 0; i < NUM_SINGLES; i++) begin
      top_half.fire[i] = sources[SRC_SINGLE_TOP+i];
      bottom_half.fire[i] = sources[SRC_SINGLE_BOTTOM+i];
    end
    if (released.exists(source_frame)) begin
      pair_in_t pairs;
      mc_in_t   mc;
      single_queue[cycle+single_delay] = top_half;
      single_queue[cycle+single_delay+1] = bottom_half;
      pairs.frame = source_frame;
      for (int i = 0; i < NUM_PAIRS; i++) pairs.fire[i] = sources[SRC_PAIR+i];
      pair_queue[cycle+PAIR_DELAY] = pairs;
      mc.frame = source_frame;
      mc.mult_fire = sources[SRC_MULT];
      mc.calib_fire.led = sources[SRC_LED];
      mc.calib_fire.cosmic = sources[SRC_COSMIC];
      mc.calib_fire.hodo = sources[SRC_HODO];
      mc.calib_fire.pulser = sources[SRC_PULSER];
      mc_queue[cycle+MC_DELAY] = mc;
    end

    // Finalize frame X-30
    final_frame = frame_t'(frame - WORD_READY_FRAMES);
    if (released.exists(final_frame)) begin
      word_t  word;
      longint leave;
      if (commit_pending && final_frame == commit_frame) begin
        model.commit(commit_trig, commit_latency);
      end
      word.frame = final_frame;
      word.word =
          model.finalize(frame_sources.exists(final_frame) ? frame_sources[final_frame] : '0);
      source_expect.push_back(frame_sources.exists(final_frame) ? frame_sources[final_frame] : '0);
      word.late = model.latency < int'(align_delay) + WORD_READY_FRAMES + 1;
      word.latency = model.latency;
      if (word.late) begin
        leave = cycle + 3;
      end else begin
        leave = cycle + 2 * (model.latency - WORD_READY_FRAMES - int'(align_delay));
      end
      add_expected(leave, word);
      released.delete(final_frame);
    end
    if (frame_sources.exists(frame_t'(final_frame - 8))) begin
      frame_sources.delete(frame_t'(final_frame - 8));
    end

    // Pending clears after the release of C+32
    if (commit_pending && frame == frame_t'(commit_frame + COMMIT_HOLD)) begin
      pending_clear_cycle = cycle + 1;
    end
  endfunction

  // Lower ALIGN_DELAY in this phase 0: release jumps to the frame due under the new value, and the
  // released frames not yet finalized are finalized in frame order at once
  function automatic void lower_align();
    frame_t first;
    first = frame_t'(next_release - WORD_READY_FRAMES);
    for (int k = 0; k < WORD_READY_FRAMES; k++) begin
      frame_t frame;
      word_t  word;
      frame = frame_t'(first + k);
      if (!released.exists(frame)) continue;
      word.frame = frame;
      word.word  = model.finalize(frame_sources.exists(frame) ? frame_sources[frame] : '0);
      source_expect.push_back(frame_sources.exists(frame) ? frame_sources[frame] : '0);
      word.late = 1'b0;
      word.latency = model.latency;
      add_expected(cycle + 2 * (int'(frame_t'(frame + model.latency - counter))), word);
      released.delete(frame);
      catch_up_words++;
    end
    align_delay  = ALIGN_W'(drop_value);
    next_release = frame_t'(counter - align_delay);
    drop_request = 1'b0;
  endfunction

  // Drive one cycle and check its outputs
  task automatic step();
    logic  expect_word;
    word_t word;
    @(negedge clk);
    cycle++;

    // Time base
    rel_valid = 1'b0;
    if (!rst_n) begin
      phase   = 1'b1;
      counter = '1;
    end else if (phase) begin
      phase = 1'b0;
      if (sync_request) begin
        counter = sync_value;
        sync_frame = sync_value;
        synced = 1'b1;
        next_release = sync_value;
        sync_request = 1'b0;
      end else begin
        counter++;
      end
      if (drop_request) begin
        lower_align();
      end
    end else begin
      phase = 1'b1;
    end

    // Take a raised delay in the cycle after the release of C, as the time base does
    if (cycle == raise_cycle) begin
      align_delay = ALIGN_W'(raise_value);
      raise_cycle = -1;
    end

    // Commit window
    if (commit_pending && cycle == pending_clear_cycle) begin
      commit_pending = 1'b0;
    end
    if (!commit_pending && !commit_request) begin
      cfg = random_cfg();
    end
    if (restore_enable) begin
      out_enable = saved_enable;
      restore_enable = 1'b0;
    end
    if (commit_request && rst_n && synced && !phase) begin
      if (commit_hold) begin
        saved_enable = out_enable;
        out_enable = 1'b0;
        restore_enable = 1'b1;
      end
      commit_pending = 1'b1;
      commit_frame   = frame_t'(next_release + COMMIT_LEAD);
      model.request(commit_frame, commit_latency);
      last_commit_frame = commit_frame;
      commit_request = 1'b0;
    end

    // Monitor pulses take the values before this cycle's events
    mon_snapshot = 1'b0;
    mon_clear = 1'b0;
    if (rst_n && !phase && (snapshot_request || clear_request)) begin
      mon_snapshot = snapshot_request;
      mon_clear = clear_request;
      model.monitor(snapshot_request, clear_request);
      snapshot_request = 1'b0;
      clear_request = 1'b0;
    end

    // Release
    if (rst_n && synced && !phase && counter == frame_t'(next_release + align_delay)) begin
      rel_valid = 1'b1;
      rel_frame = next_release;
      on_release(next_release);
      if (raise_request && commit_pending && next_release == commit_frame) begin
        raise_cycle   = cycle + 1;
        raise_request = 1'b0;
      end
      next_release++;
    end

    // Singles, with noise on the bus while idle. Frames before S get no singles.
    if (single_queue.exists(cycle)) begin
      single_valid = rst_n;
      single_frame = single_queue[cycle].frame;
      single_top   = single_queue[cycle].top;
      single_fire  = single_queue[cycle].fire;
      single_queue.delete(cycle);
    end else begin
      single_valid = 1'b0;
      single_frame = frame_t'($urandom());
      single_top   = 1'($urandom());
      single_fire  = NUM_SINGLES'($urandom());
    end

    // Pairs, multiplicity and calibration, with noise on the bus while idle
    if (pair_queue.exists(cycle)) begin
      pair_valid = rst_n;
      pair_frame = pair_queue[cycle].frame;
      pair_fire  = pair_queue[cycle].fire;
      pair_queue.delete(cycle);
    end else begin
      pair_valid = 1'b0;
      pair_frame = frame_t'($urandom());
      pair_fire  = NUM_PAIRS'($urandom());
    end
    if (mc_queue.exists(cycle)) begin
      mc_valid   = rst_n;
      mc_frame   = mc_queue[cycle].frame;
      mult_fire  = mc_queue[cycle].mult_fire;
      calib_fire = mc_queue[cycle].calib_fire;
      mc_queue.delete(cycle);
    end else begin
      mc_valid   = 1'b0;
      mc_frame   = frame_t'($urandom());
      mult_fire  = 1'($urandom());
      calib_fire = calib_fire_t'($urandom());
    end

    // Word leaving in this cycle, after the on-time words that a lowered latency drops
    expect_word = 1'b0;
    if (expected.exists(cycle)) begin
      word_t due[$];
      foreach (expected[cycle][index]) begin
        word_t candidate;
        candidate = expected[cycle][index];
        if (candidate.late || !model.superseded(candidate.frame, candidate.latency)) begin
          due.push_back(candidate);
        end
      end
      if (due.size() > 1) begin
        check(!out_enable, "testbench error: two words due with the output enabled");
      end else if (due.size() == 1) begin
        word = due[0];
        expect_word = out_enable;
        if (expect_word && word.late) model.live.late++;
        if (expect_word) model.live.sent++;
      end
      expected.delete(cycle);
    end
    if (rst_n && !out_enable) disabled[{counter, phase}] = 1'b1;

    @(posedge clk);
    if (!rst_n) begin
      reset_count++;
      check(!trig_valid && !source_valid, "output valid during reset");
    end else begin
      reset_count = 0;
      check(trig_valid == expect_word, $sformatf(
            "o_trig_valid %0d (frame %0d), expected %0d (frame %0d)",
            trig_valid,
            trig_valid ? trig_frame : frame_t'(0),
            expect_word,
            expect_word ? word.frame : frame_t'(0)
            ));
      if (trig_valid) begin
        exit_count[trig_frame] = exit_count.exists(trig_frame) ? exit_count[trig_frame] + 1 : 1;
        exit_late[trig_frame] = trig_late;
        exit_counter[trig_frame] = counter;
        exit_phase[trig_frame] = phase;
      end
      if (trig_valid && expect_word) begin
        check(trig_frame == word.frame && trig_word == word.word && trig_late == word.late,
              $sformatf(
              "word of frame %0d word %08h late %0d, expected frame %0d word %08h late %0d",
              trig_frame,
              trig_word,
              trig_late,
              word.frame,
              word.word,
              word.late
              ));
        words_sent++;
        if (word.late) late_words++;
        for (int b = 0; b < TRIG_BITS; b++) begin
          if (word.word[b]) words_checked_bit[b]++;
        end
        if (!first_word_seen) begin
          first_word_seen  = 1'b1;
          first_word_frame = trig_frame;
        end
      end
      if (late_event) late_events++;
      if (source_valid) begin
        sources_t wanted;
        wanted = (source_expect.size() > 0) ? source_expect.pop_front() : 'x;
        check(source === wanted, $sformatf("sources %05h, expected %05h", source, wanted));
        sources_checked++;
      end
      if (mon_addr_previous != '0 && !snapshot_previous && (strict_read || mon_addr == mon_addr_previous)) begin
        check(mon_rdata == model.read(mon_addr_previous), $sformatf(
              "monitor %04h read %0d, expected %0d%s",
              mon_addr_previous,
              mon_rdata,
              model.read(
                  mon_addr_previous
              ),
              strict_read ? " (address for one cycle only)" : ""
              ));
      end
    end
    snapshot_previous = mon_snapshot;
    mon_addr_previous = mon_addr;

    // Return clear of the edge, so that inputs the caller sets next never race the flops
    #0.25;
  endtask

  task automatic run_cycles(int cycles);
    repeat (cycles) step();
  endtask

  task automatic run_frames(int frames);
    run_cycles(2 * frames);
  endtask

  // Run until phase 0 of a counter value
  task automatic run_until(frame_t value);
    do step(); while (!(counter == value && !phase));
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    synced = 1'b0;
    commit_pending = 1'b0;
    commit_request = 1'b0;
    pending_clear_cycle = -1;
    model.reset();
    single_queue.delete();
    pair_queue.delete();
    mc_queue.delete();
    source_expect.delete();
    frame_sources.delete();
    released.delete();
    expected.delete();
    disabled.delete();
    exit_count.delete();
    exit_late.delete();
    exit_counter.delete();
    exit_phase.delete();
    raise_request = 1'b0;
    raise_cycle = -1;
    first_word_seen = 1'b0;
    run_cycles(RESET_CYCLES);
    rst_n = 1'b1;
  endtask

  task automatic do_sync(frame_t value);
    sync_value   = value;
    sync_request = 1'b1;
    while (sync_request) step();
  endtask

  // Commit through the csr timing, C = R + 48, and wait until it clears
  task automatic commit(cfg_trig_t trig, int latency, logic hold_output);
    cfg.trig = trig;
    cfg.run.latency = LATENCY_W'(latency);
    commit_trig = trig;
    commit_latency = latency;
    commit_request = 1'b1;
    commit_hold = hold_output;
    while (commit_request) step();
    $display("commit: C %0d at counter %0d, latency %0d", commit_frame, counter, latency);
    while (commit_pending) step();
  endtask

  // Bit b takes source b modulo 17 and prescale 1
  function automatic cfg_trig_t spread_trig();
    cfg_trig_t trig;
    trig = reset_trig();
    for (int b = 0; b < TRIG_BITS; b++) begin
      trig.map[b] = SRC_W'(b % 17);
      trig.prescale[b] = 16'd1;
    end
    return trig;
  endfunction

  function automatic cfg_trig_t random_trig();
    cfg_trig_t trig;
    for (int b = 0; b < TRIG_BITS; b++) begin
      trig.map[b] = ($urandom_range(3, 0) == 0) ? SRC_W'($urandom()) :
          SRC_W'($urandom_range(NUM_SOURCES - 1, 0));
      case ($urandom_range(
          5, 0
      ))
        0: trig.prescale[b] = 16'd0;
        1: trig.prescale[b] = 16'd1;
        2: trig.prescale[b] = 16'd2;
        3: trig.prescale[b] = 16'hFFFF;
        4: trig.prescale[b] = PRESCALE_W'($urandom_range(9, 3));
        default: trig.prescale[b] = PRESCALE_W'($urandom());
      endcase
    end
    return trig;
  endfunction

  // Snapshot while the finalized frames carry no source, then read every scaler
  task automatic read_scalers(logic clear);
    quiet = 1'b1;
    quiet_start = next_release;
    while (frame_t'(next_release - quiet_start) < WORD_READY_FRAMES + EVAL_OFFSET + QUIET_FRAMES / 2) begin
      step();
    end
    while (phase) step();
    snapshot_request = 1'b1;
    clear_request = clear;
    step();
    quiet = 1'b0;
    for (int b = 0; b < TRIG_BITS; b++) begin
      read_scaler(MON_TRIG_BASE + APB_ADDR_W'(4 * b));
      read_scaler(MON_TRIG_BASE + APB_ADDR_W'('h80 + 4 * b));
    end
    foreach (mon_addr_list[i]) begin
      read_scaler(mon_addr_list[i]);
    end
  endtask

  // Hold the address over the setup and access cycles, as the APB does
  task automatic read_scaler(logic [APB_ADDR_W-1:0] addr);
    mon_addr = addr;
    run_cycles(2);
    mon_addr = '0;
    step();
  endtask

  // The value for an address in one cycle appears in the next
  task automatic test_read_timing();
    strict_read = 1'b1;
    foreach (mon_addr_list[i]) begin
      mon_addr = mon_addr_list[i];
      step();
    end
    for (int b = 0; b < 4; b++) begin
      mon_addr = MON_TRIG_BASE + APB_ADDR_W'(4 * b);
      step();
    end
    mon_addr = '0;
    step();
    strict_read = 1'b0;
    report("monitor read timing");
  endtask

  task automatic report(string section);
    $display("%s: %0d passed, %0d failed so far, %0d words sent, %0d late, %0d source sets",
             section, passed, failed, words_sent, late_words, sources_checked);
  endtask

  // Reset values: every released frame has a zero word from S + 256 on
  task automatic test_first_word();
    out_enable   = 1'b1;
    align_delay  = ALIGN_W'(48);
    single_delay = 48;
    run_cycles(37);
    do_sync(frame_t'(65400));
    run_until(frame_t'(65400 + 256 + 40));
    check(first_word_seen && first_word_frame == frame_t'(65400), $sformatf(
          "first word frame %0d, expected %0d", first_word_frame, 65400));
    report("first word");
  endtask

  // Source map and prescalers, with commits in mid-traffic
  task automatic test_map_prescale();
    cfg_trig_t trig;
    trig = spread_trig();
    trig.map[17] = 5'd17;
    trig.map[18] = 5'd31;
    trig.map[19] = 5'd20;
    commit(trig, 256, 1'b0);
    run_frames(300);
    for (int round = 0; round < 4; round++) begin
      trig = random_trig();
      trig.prescale[0] = 16'd0;
      trig.prescale[1] = 16'd1;
      trig.prescale[2] = 16'd2;
      trig.prescale[3] = 16'hFFFF;
      trig.map[0] = 5'(round);
      trig.map[1] = 5'(round);
      trig.map[2] = 5'(round);
      trig.map[3] = 5'(round);
      commit(trig, 256, 1'b0);
      run_frames(400);
    end
    report("map and prescale");

    // Enable toggled every cycle
    repeat (800) begin
      out_enable = $urandom_range(2, 0) != 0;
      step();
    end
    out_enable = 1'b1;
    report("output enable");
  endtask

  // Snapshot, clear, and both in one cycle
  task automatic test_scalers();
    read_scalers(1'b0);
    run_frames(200);
    read_scalers(1'b1);
    run_frames(150);
    read_scalers(1'b0);
    while (phase) step();
    clear_request = 1'b1;
    step();
    run_frames(100);
    read_scalers(1'b0);
    report("scalers");
  endtask

  // Bits at prescale 65535 and its neighbours on an always-firing source
  task automatic test_long_prescale();
    cfg_trig_t trig;
    trig = reset_trig();
    trig.map[0] = 5'd0;
    trig.prescale[0] = 16'hFFFF;
    trig.map[1] = 5'd0;
    trig.prescale[1] = 16'hFFFE;
    trig.map[2] = 5'd0;
    trig.prescale[2] = 16'h8000;
    trig.map[3] = 5'd4;
    trig.prescale[3] = 16'hFFFF;
    trig.map[4] = 5'd0;
    trig.prescale[4] = 16'd2;
    source_always = sources_t'(1);
    source_percent = 10;
    for (int b = 0; b < TRIG_BITS; b++) words_checked_bit[b] = 0;
    commit(trig, 256, 1'b0);
    run_frames(200);
    for (int b = 0; b < TRIG_BITS; b++) words_checked_bit[b] = 0;
    run_frames(65536 + 100);
    check(words_checked_bit[0] == 1 && words_checked_bit[1] == 1 && words_checked_bit[2] == 2,
          $sformatf(
          "prescale 65535, 65534, 32768 passed %0d, %0d, %0d words",
          words_checked_bit[0],
          words_checked_bit[1],
          words_checked_bit[2]
          ));
    read_scalers(1'b0);
    source_always  = '0;
    source_percent = 50;
    report("prescale 65535");
  endtask

  // Reset with words in flight, then LATENCY 1024
  task automatic test_latency_1024();
    run_frames(3);
    do_reset();
    out_enable   = 1'b1;
    single_delay = 20;
    run_cycles(11);
    do_sync(frame_t'(1000));
    run_frames(60);
    commit(spread_trig(), 1024, 1'b1);
    run_frames(1024 + 300);
    report("latency 1024");
  endtask

  // LATENCY 128 at the largest ALIGN_DELAY
  task automatic test_latency_128();
    do_reset();
    align_delay  = ALIGN_W'(ALIGN_DELAY_MAX);
    single_delay = 33;
    run_cycles(20);
    do_sync(frame_t'(20000));
    run_frames(20);

    // Hold the output while words at both latencies fall due together
    out_enable = 1'b0;
    commit(random_trig(), 128, 1'b0);
    run_until(frame_t'(last_commit_frame + 260));
    out_enable = 1'b1;
    run_frames(500);
    report("latency 128");
  endtask

  // Late words at LATENCY below ALIGN_DELAY + 31, one step either side
  task automatic test_late(int delay);
    int late_before;
    do_reset();
    late_events  = 0;
    late_words   = 0;
    align_delay  = ALIGN_W'(delay);
    single_delay = (delay % 2 == 0) ? 11 : 6;
    out_enable   = 1'b1;
    run_cycles(4);
    do_sync(frame_t'(300 + delay));
    run_frames(10);
    commit(spread_trig(), 256, 1'b1);
    run_frames(280);
    commit(random_trig(), delay + 30, 1'b1);
    run_frames(300);
    commit(random_trig(), delay + 31, 1'b1);
    run_frames(300);
    commit(random_trig(), LATENCY_MIN, 1'b1);
    run_frames(300);
    read_scalers(1'b0);
    check(late_events == late_words && late_words > 500, $sformatf(
          "%0d late events for %0d late words", late_events, late_words));
    report($sformatf("late words at ALIGN_DELAY %0d", delay));
  endtask

  // ALIGN_DELAY lowered by 48 with the output on at LATENCY 128: the frames released before the
  // jump leave on time. Frames whose sources would arrive after the jump carry none.
  task automatic test_align_drop();
    int sent_before;
    do_reset();
    align_delay  = ALIGN_W'(ALIGN_DELAY_MAX);
    single_delay = 33;
    out_enable   = 1'b1;
    run_cycles(6);
    do_sync(frame_t'(7000));
    run_frames(20);

    // Hold the output while words at both latencies fall due together
    out_enable = 1'b0;
    commit(spread_trig(), 128, 1'b0);
    run_until(frame_t'(last_commit_frame + 260));
    out_enable = 1'b1;
    run_frames(100);
    quiet = 1'b1;
    run_frames(ALIGN_DELAY_MAX + 10);
    while (phase) step();
    drop_value   = ALIGN_DELAY_MAX - 48;
    drop_request = 1'b1;
    sent_before  = words_sent;
    run_frames(40);
    quiet = 1'b0;
    run_frames(300);
    check(catch_up_words == WORD_READY_FRAMES && words_sent - sent_before > 250, $sformatf(
          "align drop: %0d frames finalized at the jump, %0d words sent after it",
          catch_up_words,
          words_sent - sent_before
          ));
    report("align drop");
  endtask

  // Raise ALIGN_DELAY by a commit that sets LATENCY from old_latency to new_latency. Every frame
  // from C - 40 to C + 40 must leave exactly once, at the cycle that the realignment rule gives.
  task automatic test_align_raise(int old_delay, int raise_by, int old_latency, int new_latency);
    int     new_delay;
    int     late_count;
    int     wrong;
    frame_t first_late;
    frame_t last_late;
    int     first_offset;
    int     last_offset;
    string  late_range;
    new_delay = old_delay + raise_by;
    do_reset();
    align_delay  = ALIGN_W'(old_delay);
    single_delay = (old_delay % 2 == 0) ? 11 : 6;
    out_enable   = 1'b0;
    run_cycles(5);
    do_sync(frame_t'(4000 + 7 * raise_by));
    run_frames(10);

    // Hold the output while words at the reset latency and the old one fall due together
    commit(random_trig(), old_latency, 1'b0);
    run_until(frame_t'(last_commit_frame + 260));
    out_enable = 1'b1;
    run_frames(40);

    // Commit the raise with the output held for the request cycle only
    raise_value   = new_delay;
    raise_request = 1'b1;
    commit(random_trig(), new_latency, 1'b1);
    run_frames(new_delay + new_latency + 80);

    // Check every word of the frames around C against the rule
    late_count = 0;
    wrong = 0;
    first_late = '0;
    last_late = '0;
    for (int offset = -40; offset <= 40; offset++) begin
      frame_t frame;
      int     latency;
      int     delay;
      logic   late;
      frame_t leave;
      int     count;
      logic   seen_late;
      frame_t seen_counter;
      logic   seen_phase;
      frame = frame_t'(int'(last_commit_frame) + offset);
      latency = (offset < 0) ? old_latency : new_latency;
      delay = (offset <= -WORD_READY_FRAMES) ? old_delay : new_delay;
      late = latency < delay + WORD_READY_FRAMES + 1;
      leave = late ? frame_t'(frame + delay + WORD_READY_FRAMES + 1) : frame_t'(frame + latency);
      count = 0;
      seen_late = 1'b0;
      seen_counter = '0;
      seen_phase = 1'b0;
      if (exit_count.exists(frame)) begin
        count = exit_count[frame];
        seen_late = exit_late[frame];
        seen_counter = exit_counter[frame];
        seen_phase = exit_phase[frame];
      end
      if (count != 1 || seen_late != late || seen_counter != leave || seen_phase != late) begin
        wrong++;
      end
      check(count == 1 && seen_late == late && seen_counter == leave && seen_phase == late,
            $sformatf(
            "raise to %0d: frame C%s left %0d times, late %0d in %0d.%0d, expected late %0d in %0d.%0d",
            new_delay,
            signed_text(
                offset
            ),
            count,
            seen_late,
            seen_counter,
            seen_phase,
            late,
            leave,
            late
            ));
      if (late) begin
        if (late_count == 0) first_late = frame;
        last_late = frame;
        late_count++;
      end
    end
    first_offset = int'(signed'(frame_t'(first_late - last_commit_frame)));
    last_offset = int'(signed'(frame_t'(last_late - last_commit_frame)));
    late_range = (late_count == 0) ? "none late" :
        $sformatf("%0d late from C%s to C%s", late_count, signed_text(first_offset),
                  signed_text(last_offset));
    $display("raise %0d to %0d at LATENCY %0d then %0d: C %0d, %s, %0d wrong", old_delay,
             new_delay, old_latency, new_latency, last_commit_frame, late_range, wrong);
    read_scalers(1'b0);
    report($sformatf("align raise %0d to %0d", old_delay, new_delay));
  endtask

  // Start a run at one ALIGN_DELAY with the output on
  task automatic start_run(int delay, frame_t sync);
    do_reset();
    align_delay  = ALIGN_W'(delay);
    single_delay = (delay % 2 == 0) ? 11 : 6;
    out_enable   = 1'b1;
    run_cycles(5);
    do_sync(sync);
  endtask

  // Check every word of frames first to last against the rule of its own LATENCY. A word that
  // falls due while the output is off is not sent.
  task automatic check_frames(string name, frame_t first, frame_t last);
    int expected_sent;
    int expected_late;
    int dropped;
    int wrong;
    expected_sent = 0;
    expected_late = 0;
    dropped = 0;
    wrong = 0;
    for (frame_t frame = first; frame != frame_t'(last + 1); frame++) begin
      int     latency;
      logic   late;
      frame_t leave;
      logic   sent;
      int     count;
      latency = model.latency_of(frame);
      late = latency < int'(align_delay) + WORD_READY_FRAMES + 1;
      leave = late ? frame_t'(frame + align_delay + WORD_READY_FRAMES + 1) :
          frame_t'(frame + latency);
      sent = !disabled.exists({leave, late});
      if (!late && model.superseded(frame, latency)) begin
        sent = 1'b0;
        dropped++;
      end
      count = exit_count.exists(frame) ? exit_count[frame] : 0;
      if (sent) begin
        expected_sent++;
        if (late) expected_late++;
      end
      if (count != int'(sent) || (sent && (exit_counter[frame] != leave
          || exit_phase[frame] != late || exit_late[frame] != late))) begin
        wrong++;
      end
      check(
          count == int'(sent) && (!sent || (exit_counter[frame] == leave
            && exit_phase[frame] == late && exit_late[frame] == late)),
          $sformatf(
          "%s: frame %0d at LATENCY %0d left %0d times, last in %0d.%0d, expected %0d in %0d.%0d",
          name,
          frame,
          latency,
          count,
          count > 0 ? exit_counter[frame] : frame_t'(0),
          count > 0 ? exit_phase[frame] : 1'b0,
          sent,
          leave,
          late
          ));
    end
    $display("%s: frames %0d to %0d, %0d words sent, %0d late, %0d dropped, %0d wrong", name,
             first, last, expected_sent, expected_late, dropped, wrong);
  endtask

  // Commit each LATENCY in turn, the first right after sync and each later one a given number of
  // frames after the previous commit ends. The output is off in the request cycle of a change.
  task automatic test_latency_commits(string name, int delay, frame_t sync, int latencies[$],
                                      int gaps[$]);
    int latency;
    int longest;
    start_run(delay, sync);
    latency = RESET_LATENCY;
    longest = RESET_LATENCY;
    foreach (latencies[index]) begin
      run_frames(gaps[index]);
      commit(random_trig(), latencies[index], latencies[index] != latency);
      latency = latencies[index];
      if (latency > longest) longest = latency;
    end
    run_until(frame_t'(last_commit_frame + 120 + longest + delay + WORD_READY_FRAMES + 8));
    check_frames(name, sync, frame_t'(last_commit_frame + 120));
    read_scalers(1'b0);
    report(name);
  endtask

  // LATENCY lowered from 256 to 200, then a commit that changes only the configuration while words
  // of frames before the first commit are still due
  task automatic test_lower_then_same();
    test_latency_commits("lowered then unchanged", 48, frame_t'(821), '{200, 200}, '{0, 0});
    check(exit_count.exists(frame_t'(829)
          ) && exit_counter[frame_t'(829)] == frame_t'(1085) && !exit_count.exists(frame_t'(885)),
          "frame 829 must leave in counter frame 1085 and frame 885 must not leave");
  endtask

  // LATENCY raised, then lowered about 190 frames later
  task automatic test_raise_then_lower();
    test_latency_commits("raised then lowered", 48, frame_t'(2300), '{400, 32}, '{0, 85});
    test_latency_commits("raised then lowered", 48, frame_t'(2300), '{300, 100}, '{0, 85});
    repeat (2) begin
      test_latency_commits("raised then lowered", 48, frame_t'($urandom_range(40000, 0)),
                           '{$urandom_range(400, 260), $urandom_range(100, 32)},
                           '{0, $urandom_range(95, 75)});
    end
  endtask

  // LATENCY lowered twice and three times from 1,024
  task automatic test_lower_twice();
    test_latency_commits("lowered twice", 48, frame_t'(5000), '{1024, 700, 300}, '{0, 1100, 0});
    test_latency_commits("lowered three times", 48, frame_t'(65000),
                         '{
                             1024,
                             $urandom_range(900, 600),
                             $urandom_range(500, 200),
                             $urandom_range(150, LATENCY_MIN)
                         },
                         '{0, 1100, 0, $urandom_range(40, 0)});
  endtask

  // LATENCY raised twice from 100, then lowered
  task automatic test_raise_twice();
    test_latency_commits("raised twice", 48, frame_t'(9000), '{100, 300, 700}, '{0, 300, 0});
    test_latency_commits("raised twice then lowered", 48, frame_t'(12000),
                         '{100, $urandom_range(400, 200), $urandom_range(LATENCY_MAX, 500), 50},
                         '{0, 300, 0, 0});
  endtask

  // Commits as close as the commit rules allow, with every generation still due. At ALIGN_DELAY 8
  // eleven commits lowered by one frame each leave their words due together.
  task automatic test_commit_train();
    int latencies[$];
    int gaps[$];
    latencies.push_back(LATENCY_MAX);
    gaps.push_back(0);
    for (int index = 1; index <= 11; index++) begin
      latencies.push_back(LATENCY_MAX - index);
      gaps.push_back(index == 1 ? LATENCY_MAX + 100 : 0);
    end
    test_latency_commits("commit train", ALIGN_DELAY_MIN, frame_t'(30000), latencies, gaps);

    // Random LATENCY values, a quarter of them unchanged, with random gaps
    repeat (2) begin
      int latency;
      latencies.delete();
      gaps.delete();
      latency = RESET_LATENCY;
      for (int index = 0; index < 12; index++) begin
        if ($urandom_range(3, 0) != 0) latency = $urandom_range(LATENCY_MAX, LATENCY_MIN);
        latencies.push_back(latency);
        gaps.push_back($urandom_range(3, 0) == 0 ? $urandom_range(150, 0) : 0);
      end
      test_latency_commits("random commits", 48, frame_t'($urandom_range(65535, 0)), latencies,
                           gaps);
    end
  endtask

  initial begin
    int unsigned seed;
    // The simulator seed applies unless +seed=N is given
    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new();
    $display("tb_tct_trig_out: started");
    do_reset();

    test_first_word();
    test_map_prescale();
    test_scalers();
    test_read_timing();
    test_long_prescale();
    test_latency_1024();
    test_latency_128();
    test_late(48);
    test_late(ALIGN_DELAY_MIN);
    test_late(ALIGN_DELAY_MAX);
    test_align_drop();
    foreach (RAISE_STEPS[index]) begin
      int old_delay;
      int new_delay;
      old_delay = RAISE_STEPS[index][0];
      new_delay = old_delay + RAISE_STEPS[index][1];
      test_align_raise(old_delay, RAISE_STEPS[index][1], old_delay + WORD_READY_FRAMES + 1,
                       old_delay + WORD_READY_FRAMES + 1);
      test_align_raise(old_delay, RAISE_STEPS[index][1], new_delay + WORD_READY_FRAMES + 1,
                       new_delay + WORD_READY_FRAMES + 1);
    end
    test_align_raise(ALIGN_DELAY_MIN, 40, ALIGN_DELAY_MIN + WORD_READY_FRAMES + 1,
                     ALIGN_DELAY_MIN + 40 + WORD_READY_FRAMES + 1);

    // Late words of frames before C still leave when the same commit lowers LATENCY
    test_align_raise(ALIGN_DELAY_MIN, 40, ALIGN_DELAY_MIN + WORD_READY_FRAMES + 1, LATENCY_MIN);
    run_frames(100);

    // LATENCY changes whose words are still due when the next commit comes
    test_lower_then_same();
    test_raise_then_lower();
    test_lower_twice();
    test_raise_twice();
    test_commit_train();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_tct_trig_out: %0d checks failed", failed);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tct_trig_out: timed out");
  end

endmodule

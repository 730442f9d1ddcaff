// Link receiver and time base unit test

module tb_tct_link_rx;

  import tct_pkg::*;
  import tct_link_model_pkg::*;

  localparam int MAX_REPORTS = 40;
  localparam int DEFAULT_ALIGN = 48;
  localparam int LATE_LIMIT = 3;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   sync_valid = 1'b0;
  frame_t                                 sync_frame = '0;
  cfg_t                                   cfg;
  logic                                   commit_pending = 1'b0;
  frame_t                                 commit_frame = '0;
  logic                                   mon_snapshot = 1'b0;
  logic                                   mon_clear = 1'b0;
  logic      [ APB_ADDR_W-1:0]            mon_addr = '0;
  logic      [  NUM_LINKS-1:0]            link_valid = '0;
  logic      [  NUM_LINKS-1:0][     31:0] link_data = '0;
  logic                                   tbl_we = 1'b0;
  logic      [TBL_INDEX_W-1:0]            tbl_addr = '0;
  logic      [ APB_DATA_W-1:0]            tbl_wdata = '0;
  logic      [TBL_INDEX_W-1:0]            tbl_raddr = '0;
  logic      [ APB_DATA_W-1:0]            tbl_rdata;

  logic                                   phase;
  frame_t                                 counter;
  logic                                   synced;
  frame_t                                 synced_frame;
  logic                                   sync_mismatch;
  logic                                   tb_rel_valid;
  frame_t                                 tb_rel_frame;
  frame_t                                 tb_rel_next;
  frame_t                                 plan_open;
  logic                                   realign;
  logic      [    ALIGN_W-1:0]            align_delay;
  logic      [ APB_DATA_W-1:0]            tb_mon_rdata;

  logic                                   rel_valid;
  frame_t                                 rel_frame;
  energy_t   [  NUM_XTALS-1:0]            rel_energy;
  energy_t   [  NUM_TILES-1:0]            rel_tile;
  logic      [    NUM_AUX-1:0][RAW_W-1:0] rel_aux;
  logic      [  NUM_LINKS-1:0]            rel_link_err;
  logic                                   rel_err;
  logic      [  NUM_LINKS-1:0]            link_locked;
  logic      [ APB_DATA_W-1:0]            rx_mon_rdata;

  link_model                              model;
  int                                     passed = 0;
  int                                     failed = 0;
  int                                     reports = 0;
  longint                                 cycle = 0;

  // Scheduled stimulus by cycle
  longint                                 link_cycle                     [NUM_LINKS] [$];
  logic      [           31:0]            link_word                      [NUM_LINKS] [$];
  longint                                 link_free                      [NUM_LINKS];
  int                                     sync_at                        [longint];
  int                                     reset_at                       [longint];
  logic      [           63:0]            write_at                       [longint];
  int                                     read_at                        [longint];
  logic      [            1:0]            snapshot_at                    [longint];
  logic      [           63:0]            commit_at                      [longint];
  int                                     mon_read_at                    [longint];

  // Run state
  bit                                     phase_known = 1'b0;
  logic                                   last_phase;
  int                                     reset_left = 0;
  longint                                 hold_frame;
  bit                                     hold_active = 1'b0;
  int                                     output_lag = 0;
  longint                                 mismatch_pulses = 0;
  longint                                 snapshot_copy                  [longint];
  longint                                 snapshot_cycle;
  longint                                 snapshot_from;
  bit                                     read_pending = 1'b0;
  logic      [ APB_ADDR_W-1:0]            read_address;
  bit                                     table_read_pending = 1'b0;
  logic      [           31:0]            table_read_expected;
  int                                     table_read_entry;
  int                                     frames_checked = 0;
  longint                                 last_released;
  bit                                     last_released_known = 1'b0;
  bit                                     release_flag                   [longint];
  bit                                     release_alarm                  [longint];
  int                                     watch_energy                   [longint];
  int                                     planned_raw                    [longint];

  // Scenario timing
  longint                                 scenario_start;
  longint                                 sync_cycle;
  longint                                 first_frame;
  longint                                 commit_cycle;
  longint                                 table_frame;
  int                                     scenario_align = DEFAULT_ALIGN;
  longint                                 align_frame                    [        $];
  int                                     align_value                    [        $];
  int                                     lead                           [NUM_LINKS];
  int                                     credit                         [NUM_LINKS];

  always #5 clk = ~clk;

  tct_timebase u_timebase (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_sync_valid    (sync_valid),
      .i_sync_frame    (sync_frame),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_phase         (phase),
      .o_frame         (counter),
      .o_synced        (synced),
      .o_sync_frame    (synced_frame),
      .o_sync_mismatch (sync_mismatch),
      .o_rel_valid     (tb_rel_valid),
      .o_rel_frame     (tb_rel_frame),
      .o_rel_next      (tb_rel_next),
      .o_plan_open     (plan_open),
      .o_realign       (realign),
      .o_align_delay   (align_delay),
      .o_mon_rdata     (tb_mon_rdata)
  );

  tct_link_rx u_link_rx (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_group_rst_n   ({RESET_LINK_GROUPS{rst_n}}),
      .i_link_valid    (link_valid),
      .i_link_data     (link_data),
      .i_phase         (phase),
      .i_frame         (counter),
      .i_synced        (synced),
      .i_rel_valid     (tb_rel_valid),
      .i_rel_frame     (tb_rel_frame),
      .i_rel_next      (tb_rel_next),
      .i_plan_open     (plan_open),
      .i_realign       (realign),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .i_tbl_raddr     (tbl_raddr),
      .o_tbl_rdata     (tbl_rdata),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_rel_valid     (rel_valid),
      .o_rel_frame     (rel_frame),
      .o_rel_energy    (rel_energy),
      .o_rel_tile      (rel_tile),
      .o_rel_aux       (rel_aux),
      .o_rel_link_err  (rel_link_err),
      .o_rel_err       (rel_err),
      .o_link_locked   (link_locked),
      .o_mon_rdata     (rx_mon_rdata)
  );

  // Result bookkeeping
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, what);
      reports++;
    end
  endfunction

  function automatic cfg_t reset_cfg();
    cfg_t value;
    value = '0;
    value.run.align_delay = ALIGN_W'(DEFAULT_ALIGN);
    value.run.latency = LATENCY_W'(256);
    value.cluster.nsamples = NSAMP_W'(1);
    value.cluster.seed_threshold = E_W'(100);
    value.cluster.hit_window = K_W'(4);
    value.readout.before_frames = WINDOW_W'(2);
    value.readout.after_frames = WINDOW_W'(2);
    value.readout.word_limit = WORD_LIMIT_W'(4095);
    for (int i = 0; i < NUM_SINGLES; i++) begin
      value.single[i].emax = SUM_W'('h1FFFF);
      value.single[i].xmin = -COL_W'(32);
    end
    for (int b = 0; b < TRIG_BITS; b++) value.trig.map[b] = SRC_W'(SRC_NONE);
    return value;
  endfunction

  function automatic longint link_key(input longint frame, input int link);
    return frame * 64 + link;
  endfunction

  // Released frame against the reference
  function automatic void check_release_output();
    frame_result expected;
    int lag;
    int wrong;
    string detail;

    if (model.released.size() == 0) begin
      check(1'b0, $sformatf("released frame %0d with none expected", rel_frame));
      return;
    end
    expected = model.released.pop_front();
    frames_checked++;
    lag = int'(cycle - expected.release_cycle);
    if (output_lag == 0 && lag >= 1 && lag <= LATE_LIMIT) output_lag = lag;
    check(
        lag == output_lag, $sformatf(
        "frame %0d leaves %0d cycles after its release, before %0d", expected.frame, lag, output_lag
        ));
    check(rel_frame == frame_t'(expected.frame), $sformatf(
          "released frame %0d, expected %0d", rel_frame, frame_t'(expected.frame)));
    check(!last_released_known || expected.frame > last_released, $sformatf(
          "frame %0d released after frame %0d", expected.frame, last_released));
    last_released = expected.frame;
    last_released_known = 1'b1;

    wrong = 0;
    detail = "";
    for (int i = 0; i < NUM_XTALS; i++) begin
      if (int'(rel_energy[i]) != expected.energy[i]) begin
        if (wrong < 4) begin
          detail = {
            detail, $sformatf(" crystal %0d %0d/%0d", i, rel_energy[i], expected.energy[i])
          };
        end
        wrong++;
      end
    end
    for (int i = 0; i < NUM_TILES; i++) begin
      if (int'(rel_tile[i]) != expected.tile[i]) begin
        if (wrong < 4)
          detail = {detail, $sformatf(" tile %0d %0d/%0d", i, rel_tile[i], expected.tile[i])};
        wrong++;
      end
    end
    for (int i = 0; i < NUM_AUX; i++) begin
      if (int'(rel_aux[i]) != expected.aux[i]) begin
        if (wrong < 4)
          detail = {detail, $sformatf(" aux %0d %0d/%0d", i, rel_aux[i], expected.aux[i])};
        wrong++;
      end
    end
    check(wrong == 0, $sformatf(
          "frame %0d: %0d values differ (seen/expected):%s", expected.frame, wrong, detail));

    wrong  = 0;
    detail = "";
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (rel_link_err[l] != expected.link_err[l]) begin
        detail = {detail, $sformatf(" link %0d %0d/%0d", l, rel_link_err[l], expected.link_err[l])};
        wrong++;
      end
    end
    check(wrong == 0, $sformatf(
          "frame %0d error flags differ (seen/expected):%s", expected.frame, detail));
    release_alarm[expected.frame] = 1'b0;
    for (int l = 0; l < NUM_LINKS; l++) begin
      release_flag[link_key(expected.frame, l)] = expected.link_err[l];
      if (expected.link_err[l]) release_alarm[expected.frame] = 1'b1;
    end
    for (int i = 0; i < NUM_XTALS; i++) begin
      if (watch_energy.exists(expected.frame * NUM_XTALS + i)) begin
        watch_energy[expected.frame*NUM_XTALS+i] = int'(rel_energy[i]);
      end
    end
    check(rel_err == (rel_link_err != '0), $sformatf(
          "frame %0d alignment error %0d with link flags %h", expected.frame, rel_err, rel_link_err
          ));
  endfunction

  // Time base against the reference, for the cycle just begun
  function automatic void check_timebase(input bit released, input longint frame);
    check(tb_rel_valid == released, $sformatf(
          "time base release %0d, expected %0d", tb_rel_valid, released));
    if (released) begin
      check(tb_rel_frame == frame_t'(frame), $sformatf(
            "time base releases frame %0d, expected %0d", tb_rel_frame, frame_t'(frame)));
    end
    if (model.synced && cycle > model.sync_cycle) begin
      check(synced && synced_frame == frame_t'(model.sync_frame), "time base sync state");
      check(phase == model.phase_at(cycle) && counter == frame_t'(model.counter_at(cycle)),
            $sformatf(
            "time base at frame %0d phase %0d, expected %0d phase %0d",
            counter,
            phase,
            frame_t'(model.counter_at(
                cycle
            )),
            model.phase_at(
                cycle
            )
            ));
      check(
          tb_rel_next == frame_t'(released ? frame : model.rel_next), $sformatf(
          "time base R %0d, expected %0d", tb_rel_next, frame_t'(released ? frame : model.rel_next)
          ));
      if (!model.switch_pending && !hold_active) begin
        check(int'(align_delay) == model.align_delay, $sformatf(
              "time base ALIGN_DELAY %0d, expected %0d", align_delay, model.align_delay));
      end
    end else if (!model.synced) begin
      check(!synced, "time base synchronized before any sync pulse");
    end
  endfunction

  // Expected value of one monitor address from the snapshot copy
  function automatic longint snapshot_value(input logic [APB_ADDR_W-1:0] address);
    int link;
    int counter;
    if (snapshot_copy.exists(address)) return snapshot_copy[address];
    if (address >= MON_LINK_BASE && address < MON_LINK_BASE + NUM_LINKS * MON_LINK_STRIDE) begin
      link = int'(address - MON_LINK_BASE) / MON_LINK_STRIDE;
      counter = (int'(address - MON_LINK_BASE) % MON_LINK_STRIDE) / 4;
      if (counter < NUM_LINK_COUNTERS) begin
        return model.count_between(link, counter, snapshot_from, snapshot_cycle);
      end
    end
    return 0;
  endfunction

  function automatic void take_snapshot(input bit clear);
    snapshot_copy.delete();
    snapshot_cycle = cycle;
    snapshot_from = model.clear_cycle;
    snapshot_copy[MON_TIMEBASE_BASE] = model.mismatch_count;
    snapshot_copy[MON_TIMEBASE_BASE+4] = model.released_count;
    snapshot_copy[MON_TIMEBASE_BASE+8] = model.align_error_count;
    if (cycle - model.last_event_cycle <= QUIET_CYCLES) begin
      model.stimulus_error($sformatf(
                           "snapshot in cycle %0d, %0d cycles after a counted event",
                           cycle,
                           cycle - model.last_event_cycle
                           ));
    end
    model.quiet_from  = cycle - QUIET_CYCLES;
    model.quiet_until = cycle + QUIET_CYCLES;
    if (clear) begin
      model.clear_cycle = cycle;
      model.mismatch_count = 0;
      model.released_count = 0;
      model.align_error_count = 0;
      mismatch_pulses = 0;
    end
  endfunction

  // One clock cycle: check the outputs, step the reference, drive the inputs
  task automatic run_cycle();
    longint frame;
    bit released;
    @(negedge clk);
    link_valid = '0;
    sync_valid = 1'b0;
    tbl_we = 1'b0;
    mon_snapshot = 1'b0;
    mon_clear = 1'b0;

    if (reset_at.exists(cycle)) begin
      reset_left = reset_at[cycle];
      model.reset(cycle);
      hold_active = 1'b0;
      commit_pending = 1'b0;
      cfg = reset_cfg();
      read_pending = 1'b0;
      table_read_pending = 1'b0;
      mismatch_pulses = 0;
      output_lag = 0;
      last_released_known = 1'b0;
    end
    if (reset_left > 0) begin
      phase_known = 1'b0;
      rst_n = 1'b0;

      // A sync pulse in reset must be ignored
      if (sync_at.exists(cycle)) begin
        sync_valid = 1'b1;
        sync_frame = frame_t'(sync_at[cycle]);
      end
      reset_left--;
      drive_links(1'b0);
      cycle++;
      return;
    end
    rst_n = 1'b1;

    // Monitor requests act before the events of their cycle
    if (snapshot_at.exists(cycle)) begin
      check(phase == 1'b0, "snapshot requested outside phase 0");
      mon_snapshot = snapshot_at[cycle][0];
      mon_clear = snapshot_at[cycle][1];
      if (snapshot_at[cycle][0]) take_snapshot(snapshot_at[cycle][1]);
    end

    // Outputs of this cycle
    check(!phase_known || phase != last_phase, "time base phase did not toggle");
    phase_known = 1'b1;
    last_phase = phase;
    released = model.step_release(cycle, frame);
    check_timebase(released, frame);
    if (released && hold_active && frame >= hold_frame) begin
      hold_active = 1'b0;
    end
    if (sync_mismatch) mismatch_pulses++;
    if (rel_valid) check_release_output();
    while (model.released.size() > 0 && cycle - model.released[0].release_cycle > LATE_LIMIT) begin
      check(1'b0, $sformatf(
            "frame %0d released in cycle %0d never left the link receiver",
            model.released[0].frame,
            model.released[0].release_cycle
            ));
      void'(model.released.pop_front());
    end
    if (read_pending) begin
      longint expected;
      expected = snapshot_value(read_address);
      check((tb_mon_rdata | rx_mon_rdata) == COUNTER_W'(expected), $sformatf(
            "counter 0x%04h reads %0d, expected %0d",
            read_address,
            tb_mon_rdata | rx_mon_rdata,
            COUNTER_W'(expected)
            ));
      read_pending = 1'b0;
    end
    if (table_read_pending) begin
      check(tbl_rdata == table_read_expected, $sformatf(
            "table entry %0d reads %08h, expected %08h",
            table_read_entry,
            tbl_rdata,
            table_read_expected
            ));
      table_read_pending = 1'b0;
    end
    model.step_check(cycle);

    // Inputs of this cycle
    if (!hold_active) commit_pending = 1'b0;
    if (sync_at.exists(cycle)) begin
      sync_valid = 1'b1;
      sync_frame = frame_t'(sync_at[cycle]);
      model.sync_pulse(cycle, sync_frame);
    end
    if (write_at.exists(cycle)) begin
      check(!hold_active, "table written while a commit is pending");
      tbl_we = 1'b1;
      tbl_addr = TBL_INDEX_W'(write_at[cycle][63:32]);
      tbl_wdata = write_at[cycle][31:0];
      model.table_write(int'(write_at[cycle][63:32]), write_at[cycle][31:0]);
    end
    if (read_at.exists(cycle)) begin
      tbl_raddr = TBL_INDEX_W'(read_at[cycle]);
      table_read_pending = 1'b1;
      table_read_entry = read_at[cycle];
      table_read_expected = model.shadow[read_at[cycle]];
      check(model.written[read_at[cycle]], "test reads a table entry it never wrote");
    end
    mon_addr = '0;
    if (mon_read_at.exists(cycle)) begin
      mon_addr = APB_ADDR_W'(mon_read_at[cycle]);
      read_address = mon_addr;
      read_pending = 1'b1;
    end
    if (commit_at.exists(cycle)) begin
      longint frame_c;
      check(!hold_active, "commit requested while one is pending");
      frame_c = model.rel_next + COMMIT_LEAD;
      check(frame_c == longint'(commit_at[cycle][63:32]), $sformatf(
            "commit frame %0d differs from the planned %0d", frame_c, commit_at[cycle][63:32]));
      cfg.run.align_delay = ALIGN_W'(commit_at[cycle][15:0]);
      cfg.cluster.nsamples = NSAMP_W'(commit_at[cycle][31:16]);
      commit_pending = 1'b1;
      commit_frame = frame_t'(frame_c);
      hold_frame = frame_c + COMMIT_HOLD;
      hold_active = 1'b1;
      model.request_commit(frame_c, int'(commit_at[cycle][15:0]), int'(commit_at[cycle][31:16]));
    end
    drive_links(1'b1);
    cycle++;
  endtask

  function automatic void drive_links(input bit classify);
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (link_cycle[l].size() == 0) continue;
      if (link_cycle[l][0] < cycle) begin
        check(1'b0, $sformatf("link %0d record scheduled for past cycle %0d", l, link_cycle[l][0]));
        void'(link_cycle[l].pop_front());
        void'(link_word[l].pop_front());
        continue;
      end
      if (link_cycle[l][0] != cycle) continue;
      link_valid[l] = 1'b1;
      link_data[l]  = link_word[l].pop_front();
      void'(link_cycle[l].pop_front());
      if (classify) model.arrive(l, link_data[l], cycle);
    end
  endfunction

  task automatic run_until(input longint last);
    while (cycle < last) run_cycle();
  endtask

  // Stimulus scheduling
  function automatic void emit(input int link, input longint at, input logic [31:0] word);
    if (at < link_free[link]) at = link_free[link];
    link_cycle[link].push_back(at);
    link_word[link].push_back(word);
    link_free[link] = at + 1;
  endfunction

  function automatic void truncate_links(input longint after);
    for (int l = 0; l < NUM_LINKS; l++) begin
      while (link_cycle[l].size() > 0 && link_cycle[l][$] > after) begin
        void'(link_cycle[l].pop_back());
        void'(link_word[l].pop_back());
      end
      link_free[l] = after + 1;
    end
  endfunction

  // Release cycle of a frame under the ALIGN_DELAY commits planned so far
  function automatic longint rel_cycle(input longint frame);
    int delay;
    delay = scenario_align;
    foreach (align_frame[i]) if (frame > align_frame[i]) delay = align_value[i];
    return sync_cycle + 2 * (frame - first_frame + delay);
  endfunction

  function automatic longint early_cycle(input longint frame);
    return rel_cycle(frame - LINK_EARLY_LIMIT - 1) - WRITE_DELAY;
  endfunction

  function automatic longint latest_cycle(input longint frame);
    return rel_cycle(frame) - WRITE_DELAY - 1;
  endfunction


  function automatic longint counter_cycle(input longint frame);
    return sync_cycle + 2 * (frame - first_frame);
  endfunction

  function automatic bit channel_on(input int link, input int channel);
    if (link < NUM_XLINKS) return 1'b1;
    return (link - NUM_XLINKS) * CH_PER_LINK + channel < NUM_TILES;
  endfunction

  function automatic int channels_on(input int link);
    int total;
    total = 0;
    for (int c = 0; c < CH_PER_LINK; c++) total += channel_on(link, c);
    return total;
  endfunction

  function automatic int random_raw();
    case ($urandom_range(
        9
    ))
      0: return $urandom_range(300);
      1: return $urandom_range(65535, 60000);
      2: return $urandom_range(65535);
      default: return $urandom_range(12000);
    endcase
  endfunction

  function automatic void send_empty(input int link, input longint frame, input longint at);
    emit(link, at, make_record(frame, KIND_EMPTY, 1'b1, 0, 0));
  endfunction

  function automatic void send_sync(input int link, input longint frame, input longint at);
    emit(link, at, make_record(frame, KIND_SYNC, 1'b0, 0, int'(frame % 65536)));
  endfunction

  // Hits on the given channels, the last one closing the frame
  function automatic void send_hits(input int link, input longint frame, input longint at,
                                    input int channels[$], input bit close = 1'b1);
    foreach (channels[i]) begin
      emit(link, at, make_record(
           frame, KIND_HIT, close && i == channels.size() - 1, channels[i], random_raw()));
    end
  endfunction

  function automatic void send_burst(input int link, input longint frame, input longint at,
                                     input int hits, input int aux);
    int channels[$];
    int lines[$];
    for (int c = 0; c < CH_PER_LINK; c++) if (channel_on(link, c)) channels.push_back(c);
    channels.shuffle();
    while (channels.size() > hits) void'(channels.pop_back());
    for (int a = 0; a < aux; a++) lines.push_back(a);
    lines.shuffle();
    foreach (channels[i]) begin
      emit(link, at, make_record(
           frame, KIND_HIT, i == channels.size() - 1 && aux == 0, channels[i], random_raw()));
    end
    foreach (lines[i]) begin
      emit(link, at, make_record(
           frame, KIND_AUX, i == lines.size() - 1, lines[i], $urandom_range(65535)));
    end
  endfunction

  // Random frame content within a read budget of two records a frame
  function automatic void send_random(input int link, input longint frame, input longint at,
                                      input bit hits_allowed);
    int records;
    int hits;
    int aux;
    credit[link] += 2;
    if (credit[link] > 8) credit[link] = 8;
    records = $urandom_range(4);
    if (records > credit[link]) records = credit[link];
    aux  = (link >= NUM_XLINKS && records > 0) ? $urandom_range(records > 3 ? 3 : records) : 0;
    hits = hits_allowed ? records - aux : 0;
    if (hits > channels_on(link)) hits = channels_on(link);
    if (hits + aux == 0) begin
      credit[link] -= 1;
      send_empty(link, frame, at);
    end else begin
      credit[link] -= hits + aux;
      send_burst(link, frame, at, hits, aux);
    end
  endfunction

  // Calibration table with random entries, exact-tie entries on link 1
  function automatic void plan_table(input longint at, input bit special);
    for (int l = 0; l < NUM_LINKS; l++) begin
      for (int c = 0; c < CH_PER_LINK; c++) begin
        logic [31:0] word;
        if (!channel_on(l, c)) continue;
        word[31] = 1'b1;
        word[30:16] = $urandom_range(10000, 200);
        word[15:0] = $urandom_range(3000);
        if ($urandom_range(7) == 0) word[30:16] = $urandom_range(32767);
        if ($urandom_range(7) == 0) word[15:0] = $urandom_range(65535);
        if (special && l == 1) begin
          word[30:16] = (c % 2 == 0) ? 15'd2048 : 15'd1024;
          word[15:0]  = '0;
        end
        write_at[at] = {32'(l * CH_PER_LINK + c), word};
        at++;
      end
    end
  endfunction

  // Start a scenario: reset, sync, table, and a commit that switches the table on
  task automatic begin_scenario(input string name, input longint frame, input int nsamples,
                                input bit special_table = 1'b1);
    longint base;
    base = cycle + 2;
    $display("link rx: %s", name);
    for (int l = 0; l < NUM_LINKS; l++) begin
      link_cycle[l].delete();
      link_word[l].delete();
      link_free[l] = base;
      credit[l] = 4;
    end
    align_frame.delete();
    align_value.delete();
    release_flag.delete();
    release_alarm.delete();
    watch_energy.delete();
    planned_raw.delete();
    reset_at[base] = 4;
    plan_setup(base + 4, frame, nsamples, special_table);
    run_until(base);
  endtask

  // Every link locks at the first frame and sends empty frames until the table is on
  function automatic void plan_start(input int max_lead);
    for (int l = 0; l < NUM_LINKS; l++) begin
      lead[l] = $urandom_range(max_lead, 10);
      send_sync(l, first_frame, sync_cycle + SYNC_SETTLE + l % 3);
    end
  endfunction

  function automatic void plan_frames(input int link, input longint from, input longint upto);
    for (longint f = from; f <= upto; f++) begin
      send_random(link, f, rel_cycle(f) - 2 * lead[link], f >= table_frame);
    end
  endfunction

  // Snapshot, then read every counter and the lock state
  task automatic check_counters(input bit clear);
    longint at;
    int reads;
    while ((cycle - sync_cycle) % 2 != 0) run_cycle();
    snapshot_at[cycle] = {clear, 1'b1};
    run_cycle();
    run_until(cycle + WRITE_DELAY + 2);
    for (int l = 0; l < NUM_LINKS; l++) begin
      check(link_locked[l] == model.locked[l], $sformatf(
            "link %0d locked %0d, expected %0d", l, link_locked[l], model.locked[l]));
    end
    at = cycle;
    reads = 0;
    for (int l = 0; l < NUM_LINKS; l++) begin
      for (int k = 0; k < NUM_LINK_COUNTERS; k++) begin
        mon_read_at[at+reads] = MON_LINK_BASE + APB_ADDR_W'(l * MON_LINK_STRIDE + 4 * k);
        reads++;
      end
    end
    for (int k = 0; k < 3; k++) begin
      mon_read_at[at+reads] = MON_TIMEBASE_BASE + APB_ADDR_W'(4 * k);
      reads++;
    end
    mon_read_at[at+reads] = MON_LINK_BASE + APB_ADDR_W'(NUM_LINKS * MON_LINK_STRIDE);
    reads++;
    run_until(at + reads + 1);
  endtask

  task automatic finish_scenario(input longint last);
    run_until(last);
    check(model.stimulus_errors == 0, $sformatf(
          "%0d records fell outside what the specification predicts, last: %s",
          model.stimulus_errors,
          model.stimulus_note
          ));
    model.stimulus_errors = 0;
    check_counters(1'b0);
    check(mismatch_pulses == model.mismatch_count, $sformatf(
          "%0d sync mismatch pulses, expected %0d", mismatch_pulses, model.mismatch_count));
  endtask

  // Lock, table and commit after a reset that ended in cycle start
  function automatic void plan_setup(input longint start, input longint frame, input int nsamples,
                                     input bit special_table);
    scenario_start = start;
    sync_cycle = start + 6;
    first_frame = frame;
    scenario_align = DEFAULT_ALIGN;
    sync_at[sync_cycle] = int'(frame % 65536);
    plan_table(start + 1, special_table);

    // Commit in a phase-1 cycle so that R is plain
    commit_cycle = start + 241;
    if ((commit_cycle - sync_cycle) % 2 == 0) commit_cycle++;
    table_frame = rel_next_at(commit_cycle) + COMMIT_LEAD;
    commit_at[commit_cycle] = {32'(table_frame), 16'(nsamples), 16'(DEFAULT_ALIGN)};
  endfunction

  // R in a phase-1 cycle under the scenario ALIGN_DELAY
  function automatic longint rel_next_at(input longint at);
    longint frame;
    frame = first_frame;
    while (rel_cycle(frame) < at) frame++;
    return frame;
  endfunction

  // Request a commit in the first phase-1 cycle at or after a given cycle
  function automatic longint plan_commit(input longint at, input int align, input int nsamples);
    longint frame_c;
    if ((at - sync_cycle) % 2 == 0) at++;
    frame_c = rel_next_at(at) + COMMIT_LEAD;
    commit_at[at] = {32'(frame_c), 16'(nsamples), 16'(align)};
    align_frame.push_back(frame_c);
    align_value.push_back(align);
    return frame_c;
  endfunction

  function automatic void plan_tail(input longint from, input longint upto, input int tail_lead);
    for (longint f = from; f <= upto; f++) begin
      for (int l = 0; l < NUM_LINKS; l++) send_empty(l, f, rel_cycle(f) - 2 * tail_lead);
    end
  endfunction

  // Random traffic, skew between links, a frame dropped in a burst, the frame number wrap
  task automatic scenario_random();
    longint last;
    longint burst;
    begin_scenario("random traffic with skew, across the frame number wrap", 65300, $urandom_range(
                   127, 1));
    plan_start(70);
    lead[2] = 40;
    last = table_frame + 200;
    burst = table_frame + 50;
    for (longint f = first_frame; f <= last; f++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (l == 2 && f >= burst - 12 && f <= burst + 14) begin
          if (f == burst) send_burst(2, f, rel_cycle(f) - 80, 16, 0);
          else if (f == burst + 2) send_burst(2, f, rel_cycle(f) - 80, 6, 0);
          else if (f != burst + 1) send_empty(2, f, rel_cycle(f) - 80);
          continue;
        end
        send_random(l, f, rel_cycle(f) - 2 * lead[l], f >= table_frame);
      end
    end
    plan_tail(last + 1, last + 90, 20);
    finish_scenario(rel_cycle(last + 16));
  endtask

  // Every error class, sync records, sync pulses, and counters cleared in mid-run
  task automatic scenario_errors();
    longint frame_g;
    longint frame_h;
    longint far;
    longint resume;
    longint last;
    longint relock;
    int channels[$];
    begin_scenario("error classes, sync handling and counter clear", 2000, $urandom_range(127, 1));

    // Records before the frame sync, the first one in the first cycle after reset
    emit(0, scenario_start, make_record(first_frame, KIND_HIT, 1'b1, 0, 100));
    emit(0, scenario_start + 2, make_record(
         first_frame, KIND_SYNC, 1'b0, 0, int'(first_frame % 65536)));
    plan_start(30);
    for (int l = 0; l < NUM_LINKS; l++) lead[l] = 30;
    link_cycle[4].delete();
    link_word[4].delete();
    link_free[4] = sync_cycle + SYNC_SETTLE;
    emit(4, sync_cycle + SYNC_SETTLE, make_record(first_frame, KIND_EMPTY, 1'b1, 0, 0));
    emit(4, sync_cycle + SYNC_SETTLE, make_record(first_frame, KIND_HIT, 1'b1, 3, 0));
    send_sync(4, first_frame, sync_cycle + SYNC_SETTLE);

    frame_g = table_frame + 10;
    sync_at[counter_cycle(frame_g)] = int'(frame_g % 65536);
    sync_at[counter_cycle(frame_g+2)] = int'((frame_g + 3) % 65536);
    sync_at[counter_cycle(frame_g+4)+1] = int'((frame_g + 4) % 65536);
    for (longint f = first_frame; f <= frame_g + 20; f++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        longint at;
        at = rel_cycle(f) - 60;
        if (f != frame_g && !(l == 4 && f >= frame_g + 3 && f <= frame_g + 7) &&
            !(l == 8 && f == frame_g + 1) && !(l == 11 && f == frame_g)) begin
          send_random(l, f, at, f >= table_frame && f < frame_g + 12);
          continue;
        end
        case (l)
          4: begin
            if (f == frame_g) send_empty(l, f, at);
            if (f == frame_g + 3) begin
              send_sync(l, f, at);
              send_empty(l, f, at);
            end
            if (f == frame_g + 5) begin
              send_sync(l, frame_g + 8, at);
              send_empty(l, frame_g + 8, at);
            end
          end
          5: ;
          6: begin
            channels = {0, 1};
            send_hits(l, f, at, channels);
            emit(l, at, make_record(f, KIND_HIT, 1'b0, 2, 500));
            emit(l, at, make_record(f - 1, KIND_EMPTY, 1'b1, 0, 0));
          end
          7: begin
            emit(l, at, make_record(f, KIND_HIT, 1'b0, 3, 7000));
            emit(l, at, make_record(f, KIND_HIT, 1'b0, 3, 9000));
            emit(l, at, make_record(f, KIND_HIT, 1'b1, 4, 3000));
          end
          8: begin
            if (f == frame_g) begin
              emit(l, at, make_record(f, KIND_HIT, 1'b0, 0, 2000));
              emit(l, at, make_record(f, 5, 1'b0, 1, 2000));
              emit(l, at, make_record(f, KIND_AUX, 1'b0, 0, 2000));
              emit(l, at, make_record(f, KIND_HIT, 1'b1, 2, 2000));
            end else begin
              emit(l, at, make_record(f, 7, 1'b1, 0, 0));
            end
          end
          9: begin
            emit(l, at, make_record(f, KIND_EMPTY, 1'b0, 0, 0));
            emit(l, at, make_record(f, KIND_HIT, 1'b1, 5, 4000));
          end
          11: begin
            emit(l, at, make_record(f, KIND_HIT, 1'b0, 0, 4000));
          end
          12: begin
            emit(l, at, make_record(f, KIND_AUX, 1'b0, 1, 100));
            emit(l, at, make_record(f, KIND_AUX, 1'b0, 1, 200));
            emit(l, at, make_record(f, KIND_AUX, 1'b0, 3, 300));
            emit(l, at, make_record(f, KIND_HIT, 1'b1, 0, 4000));
          end
          13: begin
            emit(l, at, make_record(f, KIND_AUX, 1'b0, 1, 150));
            emit(l, at, make_record(f, KIND_HIT, 1'b0, 10, 4000));
            emit(l, at, make_record(f, KIND_HIT, 1'b1, 0, 4000));
          end
          default: send_random(l, f, at, 1'b1);
        endcase
      end
    end

    // Links that fall behind, and a record far ahead
    frame_h = frame_g + 60;
    far = frame_h + 110;
    last = frame_h + 300;
    relock = frame_h + 231;
    for (longint f = frame_g + 21; f <= last; f++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        longint at;
        at = rel_cycle(f) - 60;
        if (l == 10 && f >= frame_h && f < far) begin
          if (f == frame_h)
            emit(l, rel_cycle(far - 132) + 1, make_record(far, KIND_HIT, 1'b0, 0, 1000));
        end else if (l == 3 && f > frame_h && f < frame_h + 131) begin
          if (f <= frame_h + 10) send_empty(l, f, rel_cycle(frame_h + 100) + 1);
        end else if (l == 5 && f > frame_h && f < relock) begin
          if (f == frame_h + 1) begin
            resume = rel_cycle(frame_h + 200) + 1;
            emit(l, resume, make_record(f, KIND_HIT, 1'b1, 7, 5000));
            emit(l, resume, make_record(f + 1, KIND_EMPTY, 1'b1, 0, 0));
            emit(l, resume, make_record(f + 2, KIND_EMPTY, 1'b1, 0, 0));
            send_sync(l, relock, resume + 5);
          end
        end else if (l == 5 && f >= relock && f <= relock + 40) begin
          send_empty(l, f, at);
        end else begin
          send_random(l, f, at, f < last - 40);
        end
      end
    end
    plan_tail(last + 1, last + 90, 30);

    // Clear in mid-run, with the release of that cycle counted after the clear
    run_until(rel_cycle(frame_g + 24));
    $display("link rx: snapshot with clear");
    check_counters(1'b1);
    finish_scenario(rel_cycle(last + 16));
  endtask

  // Reset in the middle of a burst, records in the first cycles after it, then a new run
  task automatic scenario_reset();
    longint last;
    longint reset_cycle;
    longint start;
    begin_scenario("reset in mid-traffic", 5000, $urandom_range(127, 1));
    plan_start(40);
    last = table_frame + 60;
    reset_cycle = rel_cycle(table_frame + 40) + 1;
    for (longint f = first_frame; f <= last; f++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (l == 0 && f >= table_frame + 20) continue;
        send_random(l, f, rel_cycle(f) - 2 * lead[l], f >= table_frame);
      end
    end

    // Link 0 is in the middle of a burst of eight full frames when the reset comes
    for (int k = 0; k < 8; k++) send_full(0, table_frame + 20 + k, reset_cycle - 60, 0);
    reset_at[reset_cycle] = 6;
    sync_at[reset_cycle+5] = 12345;
    start = reset_cycle + 6;
    truncate_links(start - 1);
    emit(3, start, make_record(table_frame + 90, KIND_EMPTY, 1'b1, 0, 0));
    emit(4, start + 1, make_record(table_frame + 90, KIND_SYNC, 1'b0, 0, 0));
    read_at[start] = 2 * CH_PER_LINK + 5;
    plan_setup(start, 30000, $urandom_range(127, 1), 1'b1);
    plan_start(40);
    last = table_frame + 120;
    for (longint f = first_frame; f <= last; f++) begin
      for (int l = 0; l < NUM_LINKS; l++) begin
        send_random(l, f, rel_cycle(f) - 2 * lead[l], f >= table_frame);
      end
    end
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));
  endtask

  // Send empty frames on one link, each a fixed number of cycles before its release
  function automatic void send_empties(input int link, input longint from, input longint upto,
                                       input int lead_cycles);
    for (longint f = from; f <= upto; f++) send_empty(link, f, rel_cycle(f) - lead_cycles);
  endfunction

  function automatic void send_hit(input int link, input longint frame, input longint at,
                                   input int channel, input int raw);
    emit(link, at, make_record(frame, KIND_HIT, 1'b1, channel, raw));
  endfunction

  // Send random traffic on every link not named
  function automatic void plan_others(input int named[$], input longint from, input longint upto);
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (l inside {named}) continue;
      for (longint f = from; f <= upto; f++) begin
        send_random(l, f, rel_cycle(f) - 2 * lead[l], f >= table_frame);
      end
    end
  endfunction

  function automatic void watch(input longint frame, input int crystal);
    watch_energy[frame*NUM_XTALS+crystal] = -1;
  endfunction

  // Compare the planned outcome once the counters are read back
  function automatic void expect_counts(input int link, input longint values[NUM_LINK_COUNTERS]);
    for (int k = 0; k < NUM_LINK_COUNTERS; k++) begin
      longint value;
      link_counter_e counter;
      counter = link_counter_e'(k);
      value   = snapshot_value(MON_LINK_BASE + APB_ADDR_W'(link * MON_LINK_STRIDE + 4 * k));
      check(value == values[k], $sformatf(
            "link %0d counter %s is %0d, expected %0d", link, counter.name(), value, values[k]));
    end
  endfunction

  function automatic void expect_count(input int link, input link_counter_e counter,
                                       input longint value);
    longint seen;
    seen = snapshot_value(MON_LINK_BASE + APB_ADDR_W'(link * MON_LINK_STRIDE + 4 * counter));
    check(seen == value, $sformatf(
          "link %0d counter %s is %0d, expected %0d", link, counter.name(), seen, value));
  endfunction

  function automatic void expect_flag(input longint frame, input int link, input bit value);
    if (!release_flag.exists(link_key(frame, link))) begin
      check(1'b0, $sformatf("frame %0d was never released", frame));
      return;
    end
    check(release_flag[link_key(frame, link)] == value, $sformatf(
          "frame %0d link %0d mark %0d, expected %0d",
          frame,
          link,
          release_flag[link_key(
              frame, link
          )],
          value
          ));
  endfunction

  function automatic void expect_alarm(input longint frame, input bit value);
    check(release_alarm.exists(frame) && release_alarm[frame] == value, $sformatf(
          "frame %0d alignment error, expected %0d", frame, value));
  endfunction

  function automatic void expect_energy(input longint frame, input int crystal, input int value);
    int seen;
    seen = watch_energy.exists(frame * NUM_XTALS + crystal) ?
        watch_energy[frame*NUM_XTALS+crystal] : -1;
    check(seen == value, $sformatf(
          "frame %0d crystal %0d released %0d MeV, expected %0d", frame, crystal, seen, value));
  endfunction

  function automatic int calibrate_entry(input int raw, input logic [31:0] entry,
                                         input int nsamples);
    if (!entry[31]) return 0;
    return calibrate(raw, entry[15:0], entry[30:16], nsamples);
  endfunction

  // Hit repeated after the release of its frame, with step zero and with a negative step
  task automatic scenario_repeat();
    longint frame_f;
    longint last;
    begin_scenario("hit repeated after the release of its frame", 11000, $urandom_range(127, 1));
    plan_start(30);
    frame_f = table_frame + 20;
    last = frame_f + 60;
    plan_others('{0, 1}, first_frame, last);

    // Link 0 repeats the hit at once, then skips the frames it can no longer send in time
    send_empties(0, first_frame, frame_f - 1, 60);
    send_hit(0, frame_f, rel_cycle(frame_f) - 60, 5, 3000);
    send_hit(0, frame_f, rel_cycle(frame_f) + 3, 5, 4000);
    send_empties(0, frame_f + 9, last, 16);

    // Link 1 repeats it after 31 later frames
    send_empties(1, first_frame, frame_f - 1, 60);
    send_hit(1, frame_f, rel_cycle(frame_f) - 60, 3, 5000);
    send_empties(1, frame_f + 1, frame_f + 31, 60);
    send_hit(1, frame_f, rel_cycle(frame_f) + 3, 3, 6000);
    send_empties(1, frame_f + 32, last, 60);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_counts(0, '{0, 8, 1, 0, 0, 0, 0, 0});
    expect_counts(1, '{0, 0, 1, 0, 0, 0, 0, 0});
    expect_flag(frame_f, 0, 1'b0);
    expect_flag(frame_f, 1, 1'b0);
    expect_alarm(frame_f, 1'b0);
  endtask

  // Links locked one frame before the first released frame
  task automatic scenario_before_first();
    longint last;
    begin_scenario("records for the frame before the first release", 13000, $urandom_range(127, 1));
    plan_start(30);
    last = table_frame + 20;
    plan_others('{4, 5}, first_frame, last);
    for (int l = 4; l <= 5; l++) begin
      link_cycle[l].delete();
      link_word[l].delete();
      link_free[l] = sync_cycle + SYNC_SETTLE;
      send_sync(l, first_frame - 1, sync_cycle + SYNC_SETTLE);
    end
    send_hit(4, first_frame - 1, sync_cycle + SYNC_SETTLE, 2, 5000);
    send_empty(5, first_frame - 1, sync_cycle + SYNC_SETTLE);
    send_empties(4, first_frame, last, 60);
    send_empties(5, first_frame, last, 60);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_counts(4, '{1, 0, 0, 0, 0, 0, 0, 0});
    expect_counts(5, '{1, 0, 0, 0, 0, 0, 0, 0});
    check(!release_alarm.exists(first_frame - 1), $sformatf(
          "frame %0d before the first release was released", first_frame - 1));
    expect_flag(first_frame, 4, 1'b0);
    expect_flag(first_frame, 5, 1'b0);
    expect_alarm(first_frame, 1'b0);
  endtask

  // Every channel of a link in one frame, then the aux lines, the last record closing the frame
  function automatic void send_full(input int link, input longint frame, input longint at,
                                    input int aux);
    int channels[$];
    for (int c = 0; c < CH_PER_LINK; c++) if (channel_on(link, c)) channels.push_back(c);
    channels.shuffle();
    foreach (channels[i]) begin
      int raw;
      raw = random_raw();
      planned_raw[hit_key(frame, link, channels[i])] = raw;
      emit(link, at, make_record(
           frame, KIND_HIT, aux == 0 && i == channels.size() - 1, channels[i], raw));
    end
    for (int a = 0; a < aux; a++) begin
      emit(link, at, make_record(frame, KIND_AUX, a == aux - 1, a, $urandom_range(65535, 1)));
    end
  endfunction

  function automatic longint hit_key(input longint frame, input int link, input int channel);
    return link_key(frame, link) * CH_PER_LINK + channel;
  endfunction

  function automatic void watch_link(input longint frame, input int link);
    for (int c = 0; c < CH_PER_LINK; c++) watch(frame, link * CH_PER_LINK + c);
  endfunction

  // Released energies of a crystal link against the planned raw values and a table
  function automatic void expect_link_hits(input longint frame, input int link, input bit use_old);
    for (int c = 0; c < CH_PER_LINK; c++) begin
      int crystal;
      int value;
      crystal = link * CH_PER_LINK + c;
      value   = 0;
      if (planned_raw.exists(hit_key(frame, link, c))) begin
        value = use_old ? calibrate_entry(int'(planned_raw[hit_key(frame, link, c)]),
                                          model.old_table[crystal], model.old_nsamples) :
            calibrate_entry(int'(planned_raw[hit_key(frame, link, c)]), model.active[crystal],
                            model.nsamples);
      end
      expect_energy(frame, crystal, value);
    end
  endfunction

  function automatic void expect_clean(input int link, input longint from, input longint upto);
    expect_counts(link, '{0, 0, 0, 0, 0, 0, 0, 0});
    for (longint f = from; f <= upto; f++) expect_flag(f, link, 1'b0);
  endfunction

  // Eight frames of 16 hits on every crystal link back to back, the last record at the latest
  // arrival, and a hodoscope link with 16 tiles and 3 aux records a frame running 10 frames early
  task automatic scenario_burst();
    longint frame_f;
    longint last;
    longint start;
    longint hodo_start;
    int hodo;
    int named[$];
    begin_scenario("full bursts at the latest arrival on every link", 20000, $urandom_range(127, 1
                   ));
    plan_start(30);
    frame_f = table_frame + 80;
    last = frame_f + 40;
    hodo = NUM_XLINKS;
    start = latest_cycle(frame_f + 7) - 8 * CH_PER_LINK + 1;
    hodo_start = latest_cycle(frame_f + 5) - 20 - 6 * (CH_PER_LINK + NUM_AUX) + 1;
    for (int l = 0; l <= hodo; l++) named.push_back(l);
    plan_others(named, first_frame, last);
    for (int l = 0; l < NUM_XLINKS; l++) begin
      send_empties(l, first_frame, frame_f - 1, int'(rel_cycle(frame_f - 1) - start) + 2);
      for (int k = 0; k < 8; k++) send_full(l, frame_f + k, start, 0);
      check(link_free[l] - 1 == latest_cycle(frame_f + 7), $sformatf(
            "link %0d burst ends in cycle %0d, the latest arrival is %0d",
            l,
            link_free[l] - 1,
            latest_cycle(
                frame_f + 7
            )
            ));
      send_empties(l, frame_f + 8, last, 16);
    end
    send_empties(hodo, first_frame, frame_f - 1, 140);
    for (int k = 0; k < 6; k++) send_full(hodo, frame_f + k, hodo_start, NUM_AUX);
    check(link_free[hodo] - 1 == latest_cycle(frame_f + 5) - 20, "hodoscope burst misplaced");
    $display(
        "link rx: bursts from cycle %0d, hodoscope from %0d, latest arrival of frame %0d in %0d",
        start, hodo_start, frame_f + 7, latest_cycle(frame_f + 7));
    send_empties(hodo, frame_f + 6, last, 16);
    for (int k = 0; k < 8; k++) watch_link(frame_f + k, 0);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    for (int l = 0; l <= hodo; l++) expect_clean(l, frame_f, frame_f + 7);
    for (int k = 0; k < 8; k++) expect_link_hits(frame_f + k, 0, 1'b0);
  endtask

  // A record at the early limit and one a frame beyond, a record at the latest arrival and one a
  // cycle later. Link 2 also drops the first hit of a frame as early and stores its last.
  task automatic scenario_limits();
    longint frame_f;
    longint last;
    int channels[$];
    int named[$];
    begin_scenario("arrival at the early limit and at the latest cycle", 21000, $urandom_range(
                   127, 1));
    plan_start(30);
    frame_f = table_frame + 80;
    last = frame_f + 40;
    named = '{1, 2, 3, 4};
    plan_others(named, first_frame, last);
    for (int l = 1; l <= 4; l++) begin
      channels = {3, 9};
      send_empties(l, first_frame, frame_f - 1, l <= 2 ? 140 : 60);
      if (l <= 2) send_hits(l, frame_f, early_cycle(frame_f) - (l - 1), channels);
      else send_hits(l, frame_f, latest_cycle(frame_f) - 1 + (l - 3), channels);
      send_empties(l, frame_f + 1, last, l <= 2 ? 140 : 16);
      watch(frame_f, l * CH_PER_LINK + 3);
      watch(frame_f, l * CH_PER_LINK + 9);
    end
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_clean(1, frame_f - 4, frame_f + 4);
    expect_counts(2, '{0, 0, 0, 1, 1, 0, 0, 0});
    expect_flag(frame_f, 2, 1'b1);
    expect_energy(frame_f, 2 * CH_PER_LINK + 3, 0);
    expect_clean(3, frame_f - 4, frame_f + 4);
    expect_counts(4, '{1, 0, 0, 1, 0, 0, 0, 0});
    expect_flag(frame_f, 4, 1'b1);
    expect_energy(frame_f, 4 * CH_PER_LINK + 9, 0);
    check(watch_energy[frame_f*NUM_XTALS+4*CH_PER_LINK+3] > 0,
          "hit at the latest arrival not used");
    check(watch_energy[frame_f*NUM_XTALS+1*CH_PER_LINK+3] > 0, "hit at the early limit not used");
  endtask

  // Nine frames of 16 hits back to back from the early limit: the first ten records of the ninth
  // frame find 128 entries held and are dropped, until the release of the first frame frees room
  task automatic scenario_overflow();
    longint frame_f;
    longint last;
    longint start;
    int named[$];
    begin_scenario("buffer overflow by a burst of nine frames", 22000, $urandom_range(127, 1));
    plan_start(30);
    frame_f = table_frame + 80;
    last = frame_f + 40;
    named = '{0};
    plan_others(named, first_frame, last);
    start = latest_cycle(frame_f + 8) - 9 * CH_PER_LINK + 1;
    send_empties(0, first_frame, frame_f - 1, 140);
    for (int k = 0; k < 9; k++) send_full(0, frame_f + k, start, 0);
    send_empties(0, frame_f + 9, last, 16);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_counts(0, '{0, 0, 0, 1, 0, 10, 0, 0});
    for (int k = 0; k < 8; k++) expect_flag(frame_f + k, 0, 1'b0);
    expect_flag(frame_f + 8, 0, 1'b1);
  endtask

  // The burst of nine frames again, with the first channel of the ninth frame sent a second time
  // after room has been freed. Its first hit was dropped at the full buffer, so the second is
  // stored, and the frame stays marked.
  task automatic scenario_overflow_repeat();
    longint frame_f;
    longint last;
    longint start;
    int channels[$];
    int named[$];
    begin_scenario("hit sent again after an overflow drop", 27000, $urandom_range(127, 1));
    plan_start(30);
    frame_f = table_frame + 80;
    last = frame_f + 40;
    named = '{0};
    plan_others(named, first_frame, last);
    start = latest_cycle(frame_f + 8) - 9 * CH_PER_LINK;
    send_empties(0, first_frame, frame_f - 1, 140);
    for (int k = 0; k < 8; k++) send_full(0, frame_f + k, start, 0);
    for (int c = 0; c < CH_PER_LINK; c++) channels.push_back(c);
    send_hits(0, frame_f + 8, start, channels, 1'b0);
    send_hit(0, frame_f + 8, start, 0, 6000);
    check(link_free[0] - 1 == latest_cycle(frame_f + 8), "repeated hit misplaced");
    send_empties(0, frame_f + 9, last, 16);
    watch(frame_f + 8, 0);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_count(0, LCNT_DUPLICATE, 0);
    check(snapshot_value(MON_LINK_BASE + APB_ADDR_W'(4 * LCNT_OVERFLOW)) > 0,
          "no overflow drop in the ninth frame");
    expect_flag(frame_f + 8, 0, 1'b1);
    check(watch_energy[(frame_f+8)*NUM_XTALS] > 0,
          "hit sent again after an overflow drop not used");
  endtask

  // A burst that starts at the early limit, with a commit requested after its first records and
  // C inside it: frames before C use the old table and frames from C the new one
  task automatic scenario_commit_burst();
    longint frame_f;
    longint frame_c;
    longint request;
    longint last;
    longint start;
    int named[$];
    begin_scenario("commit of new calibration during a burst", 23000, $urandom_range(127, 1));
    plan_start(30);
    frame_f = table_frame + COMMIT_HOLD + 100;
    last = frame_f + 40;
    named = '{0};
    plan_others(named, first_frame, last);
    start   = early_cycle(frame_f);
    request = rel_cycle(frame_f + 6 - COMMIT_LEAD) - 1;
    for (int c = 0; c < CH_PER_LINK; c++) begin
      write_at[request-40+c] = {
        32'(c), 1'b1, 15'($urandom_range(12000, 100)), 16'($urandom_range(2000))
      };
    end
    frame_c = plan_commit(request, DEFAULT_ALIGN, $urandom_range(127, 1));
    check(frame_c == frame_f + 6, $sformatf("commit frame %0d, planned %0d", frame_c, frame_f + 6));
    check(request > start && request < start + 8 * CH_PER_LINK, $sformatf(
          "commit request in cycle %0d outside the burst from cycle %0d", request, start));
    send_empties(0, first_frame, frame_f - 1, 140);
    for (int k = 0; k < 8; k++) send_full(0, frame_f + k, start, 0);
    send_empties(0, frame_f + 8, last, 16);
    for (int k = 0; k < 8; k++) watch_link(frame_f + k, 0);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_clean(0, frame_f, frame_f + 7);
    for (int k = 0; k < 8; k++) expect_link_hits(frame_f + k, 0, frame_f + k < frame_c);
  endtask

  // ALIGN_DELAY raised to 88, lowered by 48 and raised by 48 with traffic on every link. Link 3
  // sends two hits of a frame after C around the flush: the first is flushed, the second kept.
  task automatic scenario_realign();
    longint frame_c[3];
    longint frame_g;
    longint last;
    longint release_c;
    int named[$];
    begin_scenario("ALIGN_DELAY lowered and raised by 48 frames with traffic", 24000,
                   $urandom_range(127, 1));
    plan_start(40);
    frame_c[0] = plan_commit(rel_cycle(table_frame + COMMIT_HOLD) + 21, 88, model.next_nsamples);
    frame_c[1] = plan_commit(rel_cycle(frame_c[0] + COMMIT_HOLD) + 21, 40, model.next_nsamples);
    frame_c[2] = plan_commit(rel_cycle(frame_c[1] + 60) + 21, 88, model.next_nsamples);
    last = frame_c[2] + 150;
    release_c = sync_cycle + 2 * (frame_c[1] - first_frame + 88);
    frame_g = frame_c[1] + 60;
    named = '{3};
    plan_others(named, first_frame, last);
    send_empties(3, first_frame, frame_c[1], 140);
    for (longint f = frame_c[1] + 1; f < frame_g; f++) send_empty(3, f, early_cycle(f));
    check(link_free[3] <= release_c - 9, "link 3 cannot reach frame G before the flush");
    emit(3, release_c - 9, make_record(frame_g, KIND_HIT, 1'b0, 2, 4000));
    emit(3, release_c - 8, make_record(frame_g, KIND_HIT, 1'b1, 5, 4000));
    watch(frame_g, 3 * CH_PER_LINK + 2);
    watch(frame_g, 3 * CH_PER_LINK + 5);
    send_empties(3, frame_g + 1, last, 60);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_flag(frame_g, 3, 1'b1);
    expect_energy(frame_g, 3 * CH_PER_LINK + 2, 0);
    check(watch_energy[frame_g*NUM_XTALS+3*CH_PER_LINK+5] > 0, "hit after the flush not used");
    check(snapshot_value(MON_LINK_BASE + APB_ADDR_W'(3 * MON_LINK_STRIDE + 4 * LCNT_FLUSHED)) > 0,
          "no entry of link 3 flushed");
  endtask

  // A sync record takes link 5 back one frame while a later frame is in its buffer
  task automatic scenario_relock();
    longint frame_f;
    longint last;
    longint at;
    int named[$];
    begin_scenario("relock to an earlier frame with later entries held", 25000, $urandom_range(
                   127, 1));
    plan_start(30);
    frame_f = table_frame + 30;
    last = frame_f + 40;
    named = '{5};
    plan_others(named, first_frame, last);
    send_empties(5, first_frame, frame_f - 1, 60);
    at = rel_cycle(frame_f) - 60;
    emit(5, at, make_record(frame_f, KIND_HIT, 1'b1, 1, 3000));
    emit(5, at, make_record(frame_f + 1, KIND_HIT, 1'b1, 2, 3000));
    emit(5, at, make_record(frame_f + 2, KIND_HIT, 1'b1, 3, 3000));
    send_sync(5, frame_f + 1, at);
    emit(5, at, make_record(frame_f + 1, KIND_HIT, 1'b1, 4, 3000));
    emit(5, at, make_record(frame_f + 2, KIND_HIT, 1'b1, 6, 3000));
    send_empties(5, frame_f + 3, last, 60);
    for (int k = 0; k < 3; k++) watch_link(frame_f + k, 5);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_counts(5, '{0, 0, 2, 2, 1, 0, 0, 0});
    expect_flag(frame_f, 5, 1'b0);
    expect_flag(frame_f + 1, 5, 1'b1);
    expect_flag(frame_f + 2, 5, 1'b1);
    expect_energy(frame_f + 1, 5 * CH_PER_LINK + 4, 0);
    expect_energy(frame_f + 2, 5 * CH_PER_LINK + 6, 0);
    check(watch_energy[(frame_f+1)*NUM_XTALS+5*CH_PER_LINK+2] > 0,
          "hit stored before the relock lost");
    check(watch_energy[(frame_f+2)*NUM_XTALS+5*CH_PER_LINK+3] > 0,
          "hit stored before the relock lost");
  endtask

  // Link 4 stores a hit of F + 5 on channel 7, and the first hodoscope link an aux record of F + 5
  // on line 1. A sync record then takes both back to F, and frames F to F + 5 each bring the same
  // channel or line again with LAST. Every record resent is dropped and its frame marked, and
  // F + 5 keeps its first entry alone.
  task automatic scenario_revisit();
    longint frame_f;
    longint last;
    longint at;
    int hodo;
    int named[$];
    begin_scenario("relock to F after F + 5 was stored, then frames F to F + 5 again", 26000,
                   $urandom_range(127, 1));
    plan_start(30);
    hodo = NUM_XLINKS;
    frame_f = table_frame + 30;
    last = frame_f + 40;
    named = '{4, hodo, hodo + 1};
    plan_others(named, first_frame, last);
    send_empties(hodo + 1, first_frame, last, 60);
    at = rel_cycle(frame_f) - 60;

    // Store F + 5, relock to F and send F to F + 5
    send_empties(4, first_frame, frame_f - 1, 60);
    emit(4, at, make_record(frame_f + 5, KIND_HIT, 1'b1, 7, 3000));
    send_sync(4, frame_f, at);
    for (int k = 0; k <= 5; k++) emit(4, at, make_record(frame_f + k, KIND_HIT, 1'b1, 7, 5000 + k));
    send_empties(4, frame_f + 6, last, 60);

    // The same with aux records
    send_empties(hodo, first_frame, frame_f - 1, 60);
    emit(hodo, at, make_record(frame_f + 5, KIND_AUX, 1'b1, 1, 3000));
    send_sync(hodo, frame_f, at);
    for (int k = 0; k <= 5; k++) begin
      emit(hodo, at, make_record(frame_f + k, KIND_AUX, 1'b1, 1, 5000 + k));
    end
    send_empties(hodo, frame_f + 6, last, 60);

    for (int k = 0; k <= 5; k++) watch(frame_f + k, 4 * CH_PER_LINK + 7);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_counts(4, '{0, 0, 6, 6, 1, 0, 0, 0});
    expect_counts(hodo, '{0, 0, 6, 6, 1, 0, 0, 0});
    for (int k = 0; k <= 5; k++) begin
      expect_flag(frame_f + k, 4, 1'b1);
      expect_flag(frame_f + k, hodo, 1'b1);
      if (k < 5) expect_energy(frame_f + k, 4 * CH_PER_LINK + 7, 0);
    end
    check(watch_energy[(frame_f+5)*NUM_XTALS+4*CH_PER_LINK+7] > 0,
          "hit stored before the relock lost");
  endtask

  // Link 6 stores hits of F on channels 1 and 2, then a sync record relocks it to F itself. The
  // relock starts a new visit of F, which is revisited, so channel 1 sent again with LAST is
  // dropped by the revisit check and F is marked.
  task automatic scenario_relock_same();
    longint frame_f;
    longint last;
    longint at;
    int named[$];
    begin_scenario("relock to the frame being received", 27000, $urandom_range(127, 1));
    plan_start(30);
    frame_f = table_frame + 30;
    last = frame_f + 40;
    named = '{6};
    plan_others(named, first_frame, last);
    send_empties(6, first_frame, frame_f - 1, 60);
    at = rel_cycle(frame_f) - 60;

    // Store two hits of F, relock to F and send F again
    emit(6, at, make_record(frame_f, KIND_HIT, 1'b0, 1, 3000));
    emit(6, at, make_record(frame_f, KIND_HIT, 1'b0, 2, 3100));
    send_sync(6, frame_f, at);
    emit(6, at, make_record(frame_f, KIND_HIT, 1'b1, 1, 5000));
    send_empties(6, frame_f + 1, last, 60);
    watch_link(frame_f, 6);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_counts(6, '{0, 0, 1, 1, 1, 0, 0, 0});
    expect_flag(frame_f, 6, 1'b1);
    check(watch_energy[frame_f*NUM_XTALS+6*CH_PER_LINK+1] > 0, "hit stored before the relock lost");
    check(watch_energy[frame_f*NUM_XTALS+6*CH_PER_LINK+2] > 0, "hit stored before the relock lost");
  endtask

  // Link 0 and the first hodoscope link send hits and aux records for 100 frames, then only empty
  // frames for 32,968 frames, then hits and aux records again. Their last stored frame is then more
  // than half the 16-bit frame range old. Link 1 sends nothing over the same spell, then resumes
  // without a sync record until one relocks it.
  task automatic scenario_quiet();
    localparam int QUIET_FRAMES = 32768 + 200;
    localparam int RESUME_FRAMES = 60;
    longint frame_q;
    longint frame_r;
    longint frame_s;
    longint last;
    int hodo;
    int channels[$];
    int named[$];
    begin_scenario("hits after a quiet spell of 32,968 frames", 40000, $urandom_range(127, 1));
    plan_start(30);
    hodo = NUM_XLINKS;
    frame_q = table_frame + 100;
    frame_r = frame_q + QUIET_FRAMES;
    frame_s = frame_r + RESUME_FRAMES;
    last = frame_s + 40;
    $display("link rx: quiet from frame %0d, hits again from %0d", frame_q, frame_r);

    // Other links are quiet too over the spell, to keep the run short
    named = '{0, 1, hodo};
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (l inside {named}) continue;
      plan_frames(l, first_frame, frame_q + 4);
      send_empties(l, frame_q + 5, frame_r - 5, 2 * lead[l]);
      plan_frames(l, frame_r - 4, last);
    end

    // Hits and aux records before and after the spell
    channels = {2, 11};
    for (longint f = first_frame; f <= last; f++) begin
      longint at;
      at = rel_cycle(f) - 60;
      if (f < table_frame || (f >= frame_q && f < frame_r)) begin
        send_empty(0, f, at);
        send_empty(hodo, f, at);
      end else begin
        send_hits(0, f, at, channels);
        send_burst(hodo, f, at, 1, 1);
      end
    end
    for (int k = 0; k < 8; k++) watch_link(frame_r + k, 0);

    // Link 1 goes silent, resumes, and relocks with a sync record
    plan_frames(1, first_frame, frame_q - 1);
    plan_frames(1, frame_r, frame_s - 1);
    send_sync(1, frame_s, rel_cycle(frame_s) - 60);
    send_empties(1, frame_s, frame_s + 9, 60);
    for (longint f = frame_s + 10; f <= last; f++) send_hits(1, f, rel_cycle(f) - 60, channels);
    watch_link(frame_s + 10, 1);

    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_clean(0, frame_r, frame_r + 7);
    expect_clean(hodo, frame_r, frame_r + 7);
    for (int k = 0; k < 8; k++) begin
      check(watch_energy[(frame_r+k)*NUM_XTALS+2] > 0 && watch_energy[(frame_r+k)*NUM_XTALS+11] > 0,
            $sformatf("hit of frame %0d after the quiet spell not used", frame_r + k));
    end
    expect_count(1, LCNT_LATE, 1);
    expect_count(1, LCNT_PROTOCOL, 0);
    expect_flag(frame_s + 10, 1, 1'b0);
    check(watch_energy[(frame_s+10)*NUM_XTALS+CH_PER_LINK+2] > 0,
          "hit after the relock of the silent link not used");
  endtask

  // Link 2 stores a hit on channel 5 of frame G and then falls silent. A late record unlocks it,
  // and 65,536 frames after G a sync record relocks it and a hit on channel 5 arrives for
  // G + 65,536, whose 16-bit number equals that of G. Link 3 stays locked at G through the
  // silence, and its sync record announces G + 65,537, whose 16-bit number follows G.
  task automatic scenario_alias();
    localparam int ALIAS_FRAMES = 65536;
    longint frame_g;
    longint last;
    longint at;
    begin_scenario("a hit 65,536 frames after the last in-time record", 50000, $urandom_range(127, 1
                   ));
    plan_start(30);
    frame_g = table_frame + 20;
    last = frame_g + ALIAS_FRAMES + 40;
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (l != 2 && l != 3) send_empties(l, first_frame, last, 2 * lead[l]);
    end

    // Store the hit, then unlock the link with a record far behind
    send_empties(2, first_frame, frame_g - 1, 60);
    emit(2, rel_cycle(frame_g) - 60, make_record(frame_g, KIND_HIT, 1'b0, 5, 4000));
    emit(2, rel_cycle(frame_g + 200) + 1, make_record(frame_g + 1, KIND_EMPTY, 1'b1, 0, 0));

    // Relock and send the hit again one frame range later
    at = rel_cycle(frame_g + ALIAS_FRAMES) - 60;
    send_sync(2, frame_g + ALIAS_FRAMES, at);
    send_hit(2, frame_g + ALIAS_FRAMES, at, 5, 4000);
    send_empties(2, frame_g + ALIAS_FRAMES + 1, last, 60);
    watch(frame_g + ALIAS_FRAMES, 2 * CH_PER_LINK + 5);

    // Hold link 3 at G, then relock it one frame range later
    send_empties(3, first_frame, frame_g, 60);
    at = rel_cycle(frame_g + ALIAS_FRAMES + 1) - 60;
    send_sync(3, frame_g + ALIAS_FRAMES + 1, at);
    send_hit(3, frame_g + ALIAS_FRAMES + 1, at, 9, 4000);
    send_empties(3, frame_g + ALIAS_FRAMES + 2, last, 60);
    watch(frame_g + ALIAS_FRAMES + 1, 3 * CH_PER_LINK + 9);
    plan_tail(last + 1, last + 90, 30);
    finish_scenario(rel_cycle(last + 16));

    expect_count(2, LCNT_DUPLICATE, 0);
    expect_count(2, LCNT_LATE, 1);
    expect_flag(frame_g + ALIAS_FRAMES, 2, 1'b0);
    check(watch_energy[(frame_g+ALIAS_FRAMES)*NUM_XTALS+2*CH_PER_LINK+5] > 0,
          "hit one frame range after the last in-time record not used");
    expect_count(3, LCNT_PROTOCOL, 1);
    expect_flag(frame_g + ALIAS_FRAMES + 1, 3, 1'b0);
    check(watch_energy[(frame_g+ALIAS_FRAMES+1)*NUM_XTALS+3*CH_PER_LINK+9] > 0,
          "hit after the relock one frame range later not used");
  endtask

  // Run every scenario, or the one named by +scenario=N
  task automatic run_scenarios();
    int only;
    if (!$value$plusargs("scenario=%d", only)) only = 0;
    if (only == 0 || only == 1) scenario_random();
    if (only == 0 || only == 2) scenario_burst();
    if (only == 0 || only == 3) scenario_limits();
    if (only == 0 || only == 4) scenario_overflow();
    if (only == 0 || only == 5) scenario_commit_burst();
    if (only == 0 || only == 6) scenario_realign();
    if (only == 0 || only == 7) scenario_errors();
    if (only == 0 || only == 8) scenario_reset();
    if (only == 0 || only == 9) scenario_repeat();
    if (only == 0 || only == 10) scenario_before_first();
    if (only == 0 || only == 11) scenario_relock();
    if (only == 0 || only == 12) scenario_revisit();
    if (only == 0 || only == 13) scenario_quiet();
    if (only == 0 || only == 14) scenario_alias();
    if (only == 0 || only == 15) scenario_overflow_repeat();
    if (only == 0 || only == 16) scenario_relock_same();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new();
    cfg   = reset_cfg();
    $display("link rx: %0d crystal and %0d hodoscope links", NUM_XLINKS, NUM_HLINKS);
    run_scenarios();
    check(frames_checked > 0, "no released frame was compared");
    $display("link rx: %0d released frames compared", frames_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "link receiver test failed");
    $finish;
  end

endmodule

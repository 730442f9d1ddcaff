// Seed finder and compaction unit test

module tb_tct_seed;

  import tct_pkg::*;
  import tct_seed_model_pkg::*;

  // Cycles from the phase-0 cycle to the release, as the link receiver delivers it
  parameter int REL_LAG = 1;
  localparam int DRAIN_CYCLES = 80;
  localparam int MAX_REPORTS = 40;
  localparam longint START_FRAME = 65510;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          phase = 1'b0;
  logic                          rel_valid = 1'b0;
  frame_t                        rel_frame = '0;
  energy_t    [   NUM_XTALS-1:0] rel_energy = '0;
  logic                          rel_err = 1'b0;
  cfg_t                          cfg;
  logic                          commit_pending = 1'b0;
  frame_t                        commit_frame = '0;
  logic                          mon_snapshot = 1'b0;
  logic                          mon_clear = 1'b0;
  logic       [  APB_ADDR_W-1:0] mon_addr = '0;

  logic                          seed_valid;
  frame_t                        seed_frame;
  logic                          seed_top;
  logic       [  HALF_XTALS-1:0] seed_vector;
  seed_data_t [  HALF_XTALS-1:0] seed_data;
  logic                          seed_err;
  logic                          compact_valid;
  frame_t                        compact_frame;
  logic                          compact_top;
  logic       [MAX_CLUSTERS-1:0] cluster_valid;
  cluster_t   [MAX_CLUSTERS-1:0] clusters;
  logic                          overflow;
  logic       [   COUNTER_W-1:0] mon_rdata;
  logic                          overflow_event;

  seed_model                     model;
  half_result                    seed_expected              [$];
  half_result                    compact_expected           [$];
  int                            directed_seed              [longint];
  int                            passed = 0;
  int                            failed = 0;
  int                            reports = 0;
  longint                        cycle = 0;
  bit                            released_any = 1'b0;
  longint                        last_release;
  longint                        last_seed_cycle = -10;
  longint                        hold_frame;
  bit                            hold_active = 1'b0;
  longint                        overflow_events = 0;
  longint                        overflow_outputs = 0;
  longint                        last_overflow_cycle = -100;
  int                            seed_checked = 0;
  int                            compact_checked = 0;

  always #5 clk = ~clk;

  tct_seed u_seed (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_history_rst_n (rst_n),
      .i_phase         (phase),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_rel_energy    (rel_energy),
      .i_rel_err       (rel_err),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (seed_valid),
      .o_frame         (seed_frame),
      .o_top           (seed_top),
      .o_seed          (seed_vector),
      .o_data          (seed_data),
      .o_err           (seed_err)
  );

  tct_compact u_compact (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (seed_valid),
      .i_frame         (seed_frame),
      .i_top           (seed_top),
      .i_seed          (seed_vector),
      .i_data          (seed_data),
      .i_err           (seed_err),
      .i_mon_snapshot  (mon_snapshot),
      .i_mon_clear     (mon_clear),
      .i_mon_addr      (mon_addr),
      .o_valid         (compact_valid),
      .o_frame         (compact_frame),
      .o_top           (compact_top),
      .o_cluster_valid (cluster_valid),
      .o_cluster       (clusters),
      .o_overflow      (overflow),
      .o_mon_rdata     (mon_rdata),
      .o_overflow_event(overflow_event)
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

  function automatic string xtal_name(input int col, input int row);
    return $sformatf("(col %0d, row %0d)", col, row);
  endfunction

  function automatic int position_col(input int position);
    return position / HALF_ROWS;
  endfunction

  function automatic int position_row(input int position, input bit top);
    return position % HALF_ROWS + (top ? HALF_ROWS : 0);
  endfunction

  // Configuration with the register reset values
  function automatic cfg_t reset_cfg();
    cfg_t value;
    value = '0;
    value.run.align_delay = ALIGN_W'(48);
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

  // Seed output against the reference
  function automatic void check_seed_output();
    half_result expected;
    int mismatches;
    string detail;

    if (seed_expected.size() == 0) begin
      check(1'b0, $sformatf(
            "seed output for frame %0d, top %0d, with none expected", seed_frame, seed_top));
      return;
    end
    expected = seed_expected.pop_front();
    seed_checked++;
    check(seed_frame == frame_t'(expected.frame) && seed_top == expected.top, $sformatf(
          "seed output frame %0d top %0d, expected frame %0d top %0d",
          seed_frame,
          seed_top,
          frame_t'(expected.frame),
          expected.top
          ));
    if (!expected.top) begin
      check(last_seed_cycle == cycle - 1, $sformatf(
            "bottom half of frame %0d not in the cycle after the top half", seed_frame));
    end
    last_seed_cycle = cycle;
    check(seed_err == expected.err, $sformatf(
          "seed alignment flag %0d, expected %0d, frame %0d top %0d",
          seed_err,
          expected.err,
          seed_frame,
          seed_top
          ));

    // Compare the seed vector and the data of every seed
    mismatches = 0;
    detail = "";
    for (int p = 0; p < HALF_XTALS; p++) begin
      bit wrong;
      wrong = (seed_vector[p] != expected.seed[p]);
      if (expected.seed[p] && !wrong) begin
        wrong = seed_data[p].energy != SUM_W'(expected.total[p]) ||
            seed_data[p].nhits != NHIT_W'(expected.nhits[p]);
        for (int i = 0; i < 3; i++) begin
          if (seed_data[p].colsum[i] != LINE_W'(expected.colsum[p][i])) wrong = 1'b1;
          if (seed_data[p].rowsum[i] != LINE_W'(expected.rowsum[p][i])) wrong = 1'b1;
        end
      end
      if (wrong) begin
        if (mismatches < 3) begin
          detail = {
            detail,
            $sformatf(
                " %s seed %0d/%0d E %0d/%0d N %0d/%0d",
                xtal_name(
                    position_col(p), position_row(p, expected.top)
                ),
                seed_vector[p],
                expected.seed[p],
                seed_data[p].energy,
                expected.total[p],
                seed_data[p].nhits,
                expected.nhits[p]
            )
          };
        end
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf(
          "frame %0d top %0d K %0d: %0d positions differ (seen/expected):%s",
          seed_frame,
          seed_top,
          expected.window,
          mismatches,
          detail
          ));
  endfunction

  // Compact output against the reference
  function automatic void check_compact_output();
    half_result expected;
    int slot;
    bit wrong;

    if (compact_expected.size() == 0) begin
      check(1'b0, $sformatf("compact output for frame %0d with none expected", compact_frame));
      return;
    end
    expected = compact_expected.pop_front();
    compact_checked++;
    check(compact_frame == frame_t'(expected.frame) && compact_top == expected.top, $sformatf(
          "compact output frame %0d top %0d, expected frame %0d top %0d",
          compact_frame,
          compact_top,
          frame_t'(expected.frame),
          expected.top
          ));
    check(overflow == (expected.seeds > MAX_CLUSTERS), $sformatf(
          "compact overflow %0d with %0d seeds, frame %0d top %0d",
          overflow,
          expected.seeds,
          compact_frame,
          compact_top
          ));
    if (expected.seeds > MAX_CLUSTERS) begin
      overflow_outputs++;
      last_overflow_cycle = cycle;
    end

    // Take the first four seeds in ascending position
    slot = 0;
    for (int p = 0; p < HALF_XTALS && slot < MAX_CLUSTERS; p++) begin
      cluster_t seen;
      int col;
      int row;
      if (!expected.seed[p]) continue;
      col = position_col(p);
      row = position_row(p, expected.top);
      seen = clusters[slot];
      wrong = !cluster_valid[slot] || seen.frame != frame_t'(expected.frame) ||
          seen.top != expected.top || seen.col != COL_W'(col) || seen.row != ROW_W'(row) ||
          seen.energy != SUM_W'(expected.total[p]) || seen.nhits != NHIT_W'(expected.nhits[p]) ||
          seen.align_err != expected.err || seen.overflow != (expected.seeds > MAX_CLUSTERS);
      for (int i = 0; i < 3; i++) begin
        if (seen.colsum[i] != LINE_W'(expected.colsum[p][i])) wrong = 1'b1;
        if (seen.rowsum[i] != LINE_W'(expected.rowsum[p][i])) wrong = 1'b1;
      end
      check(!wrong, $sformatf(
            "cluster %0d of frame %0d top %0d: seen valid %0d %s E %0d N %0d err %0d ovf %0d, expected %s E %0d N %0d err %0d",
            slot,
            expected.frame,
            expected.top,
            cluster_valid[slot],
            xtal_name(
                seen.col, seen.row
            ),
            seen.energy,
            seen.nhits,
            seen.align_err,
            seen.overflow,
            xtal_name(
                col, row
            ),
            expected.total[p],
            expected.nhits[p],
            expected.err
            ));
      slot++;
    end
    for (int s = slot; s < MAX_CLUSTERS; s++) begin
      check(!cluster_valid[s], $sformatf(
            "cluster %0d of frame %0d top %0d valid, %0d seeds",
            s,
            expected.frame,
            expected.top,
            expected.seeds
            ));
    end
  endfunction

  // Advance one cycle, checking the outputs of the new cycle
  task automatic tick();
    @(negedge clk);
    cycle++;
    phase = ~phase;
    rel_valid = 1'b0;
    mon_snapshot = 1'b0;
    mon_clear = 1'b0;
    if (hold_active && released_any && last_release >= hold_frame) begin
      commit_pending = 1'b0;
      hold_active = 1'b0;
    end
    if (rst_n) begin
      if (seed_valid) check_seed_output();
      if (compact_valid) check_compact_output();
      if (overflow_event) overflow_events++;
    end
  endtask

  task automatic wait_phase0();
    do tick(); while (phase != 1'b0);
  endtask

  // Release one frame and queue what its release evaluates
  task automatic release_frame(input longint frame, input frame_hits hits);
    wait_phase0();
    repeat (REL_LAG) tick();
    drive_release(frame, hits);
  endtask

  function automatic void drive_release(input longint frame, input frame_hits hits);
    half_result top_half;
    half_result bottom_half;
    rel_valid = 1'b1;
    rel_frame = frame_t'(frame);
    for (int c = 0; c < NUM_XTALS; c++) rel_energy[c] = energy_t'(hits.energy[c]);
    rel_err = hits.err;
    released_any = 1'b1;
    last_release = frame;
    model.release_frame(frame, hits);

    // Frames never released are never evaluated, so nothing leaves for them
    if (!model.history.exists(frame - EVAL_OFFSET)) return;
    top_half = model.evaluate(frame - EVAL_OFFSET, 1'b1);
    bottom_half = model.evaluate(frame - EVAL_OFFSET, 1'b0);
    check_directed(top_half);
    check_directed(bottom_half);
    seed_expected.push_back(top_half);
    seed_expected.push_back(bottom_half);
    compact_expected.push_back(top_half);
    compact_expected.push_back(bottom_half);
  endfunction

  task automatic idle_frames(input int frames);
    repeat (2 * frames) tick();
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while ((seed_expected.size() > 0 || compact_expected.size() > 0) && waited < DRAIN_CYCLES) begin
      tick();
      waited++;
    end
    check(seed_expected.size() == 0, $sformatf(
          "%0d seed half-frames never came out, first frame %0d",
          seed_expected.size(),
          seed_expected.size() > 0 ? seed_expected[0].frame : 0
          ));
    check(compact_expected.size() == 0, $sformatf(
          "%0d compact half-frames never came out", compact_expected.size()));
    seed_expected.delete();
    compact_expected.delete();
  endtask

  // Request a commit of a new window and threshold at frame C
  task automatic commit(input longint frame, input int window, input int threshold);
    tick();
    check(!hold_active, "commit requested while the previous one is pending");
    tick();
    cfg.cluster.hit_window = K_W'(window);
    cfg.cluster.seed_threshold = E_W'(threshold);
    commit_pending = 1'b1;
    commit_frame = frame_t'(frame);
    hold_frame = frame + COMMIT_HOLD;
    hold_active = 1'b1;
    model.request_commit(frame, window, threshold);
  endtask

  task automatic apply_reset(input int cycles);
    tick();
    rst_n = 1'b0;
    model.reset();
    seed_expected.delete();
    compact_expected.delete();
    directed_seed.delete();
    released_any = 1'b0;
    hold_active = 1'b0;
    commit_pending = 1'b0;
    cfg = reset_cfg();
    overflow_events = 0;
    overflow_outputs = 0;
    repeat (cycles - 1) tick();
  endtask

  // Read one compact counter through the monitor port
  task automatic read_counter(input logic [APB_ADDR_W-1:0] address, input longint expected,
                              input string name);
    tick();
    mon_addr = address;
    tick();
    check(mon_rdata == COUNTER_W'(expected), $sformatf(
          "%s at 0x%04h reads %0d, expected %0d", name, address, mon_rdata, COUNTER_W'(expected)));
    mon_addr = 16'h0;
  endtask

  task automatic snapshot(input bit clear);
    check(cycle - last_overflow_cycle > 12, "snapshot taken too close to an overflow");
    wait_phase0();
    mon_snapshot = 1'b1;
    mon_clear = clear;
  endtask

  task automatic check_counters(input longint bottom, input longint top, input longint frames);
    read_counter(MON_COMPACT_BASE, bottom, "OVERFLOW_COUNT bottom");
    read_counter(MON_COMPACT_BASE + 16'h4, top, "OVERFLOW_COUNT top");
    read_counter(MON_COMPACT_BASE + 16'h8, frames, "OVERFLOW_FRAMES");
    read_counter(MON_COMPACT_BASE + 16'hC, 0, "address past the compact counters");
  endtask

  // Hand-derived seed decisions, checked against the reference and so against the unit
  function automatic void expect_seed(input longint frame, input int col, input int row,
                                      input bit is_seed);
    directed_seed[frame*NUM_XTALS+col*ROWS+row] = is_seed;
  endfunction

  function automatic void check_directed(input half_result result);
    for (int p = 0; p < HALF_XTALS; p++) begin
      int col;
      int row;
      longint key;
      col = position_col(p);
      row = position_row(p, result.top);
      key = result.frame * NUM_XTALS + col * ROWS + row;
      if (directed_seed.exists(key)) begin
        check(result.seed[p] == directed_seed[key][0], $sformatf(
              "reference gives seed %0d at %s frame %0d, hand-derived %0d",
              result.seed[p],
              xtal_name(
                  col, row
              ),
              result.frame,
              directed_seed[key]
              ));
        directed_seed.delete(key);
      end
    end
  endfunction

  // Stimulus helpers
  function automatic void put(input frame_hits hits, input int col, input int row,
                              input int energy);
    hits.energy[col*ROWS+row] = energy;
  endfunction

  function automatic int pick_energy(input int style, input int threshold);
    int choice;
    case (style)
      0: return $urandom_range(8191, 1);
      1: begin
        choice = $urandom_range(7);
        case (choice)
          0: return (threshold > 1) ? threshold - 1 : 1;
          1: return threshold;
          2: return threshold + 1;
          3, 4: return 150;
          5, 6: return 300;
          default: return 1000;
        endcase
      end
      2: return $urandom_range(8191, 7900);
      default: return $urandom_range(400, 1);
    endcase
  endfunction

  function automatic frame_hits random_hits(input int percent, input int style, input int threshold,
                                            input int err_percent);
    frame_hits hits;
    hits = new();
    for (int c = 0; c < NUM_XTALS; c++) begin
      if ($urandom_range(99) < percent) hits.energy[c] = pick_energy(style, threshold);
    end
    hits.err = ($urandom_range(99) < err_percent);
    return hits;
  endfunction

  // Peak sites at even columns and alternate rows of each half, all two crystals apart
  function automatic frame_hits peak_pattern(input longint frame, input int groups,
                                             input bit background);
    frame_hits hits;
    hits = new();
    for (int half = 0; half < 2; half++) begin
      for (int site = 0; site < COLS; site++) begin
        int col;
        int row;
        col = (site / 2) * 2;
        row = half * HALF_ROWS + (site % 2) * 2;
        if (site % groups == int'(frame % groups)) begin
          hits.energy[col*ROWS+row] = $urandom_range(8191, 4000);
        end else if (background && $urandom_range(3) == 0) begin
          hits.energy[col*ROWS+row+1] = $urandom_range(3999, 1);
        end
      end
    end
    return hits;
  endfunction

  // Directed corner cases under the reset configuration
  task automatic directed_cases(input longint base);
    frame_hits hits[longint];
    longint frame;
    for (int i = 0; i < 48; i++) hits[base+i] = new();

    // Equal neighbours in space
    put(hits[base], 5, 1, 300);
    put(hits[base], 6, 1, 300);
    expect_seed(base, 5, 1, 1);
    expect_seed(base, 6, 1, 0);
    put(hits[base], 10, 1, 300);
    put(hits[base], 11, 2, 300);
    expect_seed(base, 10, 1, 1);
    expect_seed(base, 11, 2, 0);
    put(hits[base], 14, 5, 300);
    put(hits[base], 14, 6, 300);
    expect_seed(base, 14, 5, 1);
    expect_seed(base, 14, 6, 0);

    // Array edges
    put(hits[base], 0, 0, 500);
    put(hits[base], 1, 1, 200);
    put(hits[base], COLS - 1, ROWS - 1, 500);
    put(hits[base], COLS - 2, ROWS - 1, 499);
    put(hits[base], 0, ROWS - 1, 500);
    put(hits[base], COLS - 1, 0, 500);
    expect_seed(base, 0, 0, 1);
    expect_seed(base, COLS - 1, ROWS - 1, 1);
    expect_seed(base, 0, ROWS - 1, 1);
    expect_seed(base, COLS - 1, 0, 1);

    // Both sides of the beam gap
    put(hits[base], 8, HALF_ROWS - 1, 400);
    put(hits[base], 8, HALF_ROWS, 500);
    expect_seed(base, 8, HALF_ROWS - 1, 1);
    expect_seed(base, 8, HALF_ROWS, 1);
    put(hits[base], 18, HALF_ROWS - 1, 600);
    put(hits[base], 19, HALF_ROWS, 600);
    expect_seed(base, 18, HALF_ROWS - 1, 1);
    expect_seed(base, 19, HALF_ROWS, 1);

    // Equal neighbours in time, the earlier frame wins
    put(hits[base+10], 3, 6, 250);
    put(hits[base+11], 3, 6, 250);
    expect_seed(base + 10, 3, 6, 1);
    expect_seed(base + 11, 3, 6, 0);
    put(hits[base+9], 20, 2, 250);
    put(hits[base+10], 21, 2, 250);
    expect_seed(base + 9, 20, 2, 1);
    expect_seed(base + 10, 21, 2, 0);

    // Larger hit one frame after a candidate seed
    put(hits[base+20], 17, 2, 400);
    put(hits[base+21], 18, 2, 450);
    expect_seed(base + 20, 17, 2, 0);
    expect_seed(base + 21, 18, 2, 1);

    // Sums past the record field
    put(hits[base+30], 21, 6, 8191);
    for (int dc = -1; dc <= 1; dc++) begin
      for (int dr = -1; dr <= 1; dr++) begin
        if (dc != 0 || dr != 0) put(hits[base+30], 21 + dc, 6 + dr, 8190);
      end
    end
    expect_seed(base + 30, 21, 6, 1);
    for (int col = 1; col <= 2; col++) begin
      for (int row = HALF_ROWS; row <= HALF_ROWS + 1; row++) put(hits[base+30], col, row, 8191);
    end
    expect_seed(base + 30, 1, HALF_ROWS, 1);
    expect_seed(base + 30, 2, HALF_ROWS + 1, 0);

    // Threshold edge
    put(hits[base+40], 12, 1, 99);
    put(hits[base+40], 12, 6, 100);
    expect_seed(base + 40, 12, 1, 0);
    expect_seed(base + 40, 12, 6, 1);

    for (int i = 0; i < 48; i++) begin
      hits[base+i].err = (i == 29);
      release_frame(base + i, hits[base+i]);
    end
  endtask

  // Hits of one crystal d frames apart, seeds depend on K
  task automatic window_cases(input longint base, input int window, input int threshold);
    frame_hits hits[longint];
    for (int i = 0; i < 24; i++) hits[base+i] = new();
    for (int d = 1; d <= 4; d++) begin
      int col;
      col = 5 * d - 3;
      put(hits[base+4], col, 1, 300);
      put(hits[base+4+d], col, 1, 350);
      expect_seed(base + 4, col, 1, window < d && threshold <= 300);
      expect_seed(base + 4 + d, col, 1, 1);
      put(hits[base+14], col, 5, 350);
      put(hits[base+14+d], col + 1, 6, 300);
      expect_seed(base + 14, col, 5, 1);
      expect_seed(base + 14 + d, col + 1, 6, window < d && threshold <= 300);
    end
    for (int i = 0; i < 24; i++) release_frame(base + i, hits[base+i]);
  endtask

  task automatic random_block(input longint base, input int frames, input int percent,
                              input int style, input int threshold);
    for (int i = 0; i < frames; i++) begin
      release_frame(base + i, random_hits(percent, style, threshold, 6));
    end
  endtask

  task automatic full_load(input longint base, input int frames, input int groups,
                           input int minimum);
    int fewest;
    fewest = HALF_XTALS;
    for (int i = 0; i < frames; i++) begin
      release_frame(base + i, peak_pattern(base + i, groups, 1'b1));
      if (i >= 8 && seed_expected.size() >= 2) begin
        if (seed_expected[$].seeds < fewest) fewest = seed_expected[$].seeds;
        if (seed_expected[$-1].seeds < fewest) fewest = seed_expected[$-1].seeds;
      end
    end
    check(fewest >= minimum, $sformatf(
          "full load with %0d groups gave only %0d seeds in a half-frame", groups, fewest));
  endtask

  task automatic quiet_frames(input longint base, input int frames);
    frame_hits empty;
    empty = new();
    for (int i = 0; i < frames; i++) release_frame(base + i, empty);
  endtask

  initial begin
    longint frame;
    longint bottom;
    longint top;
    longint frames;
    int seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new();
    cfg   = reset_cfg();
    $display("seed test: %0d crystals, %0d per half, release %0d cycle after phase 0", NUM_XTALS,
             HALF_XTALS, REL_LAG);

    apply_reset(4);
    rst_n = 1'b1;
    frame = START_FRAME;

    $display("seed test: directed cases, K 4, crossing the frame number wrap");
    directed_cases(frame);
    frame += 48;

    $display("seed test: random load under the reset configuration");
    random_block(frame, 60, 8, 1, 100);
    frame += 60;
    random_block(frame, 30, 30, 0, 100);
    frame += 30;
    quiet_frames(frame, 16);
    frame += 16;
    drain();
    check(directed_seed.size() == 0, "directed seed decisions left unevaluated");

    // Counters after the first load
    snapshot(1'b0);
    check_counters(model.overflow_seeds[0], model.overflow_seeds[1], model.overflow_frames);
    check(overflow_events == overflow_outputs, $sformatf(
          "%0d overflow event pulses for %0d overflowed half-frames",
          overflow_events,
          overflow_outputs
          ));

    $display("seed test: every K from 0 to 4 by commit");
    for (int window = 0; window <= 5; window++) begin
      int threshold;
      threshold = (window == 2) ? 320 : 100 + window;
      commit(last_release + 6, window, threshold);
      quiet_frames(frame, 10);
      frame += 10;
      window_cases(frame, window > 4 ? 4 : window, threshold);
      frame += 24;
      random_block(frame, 12, 10, 1, threshold);
      frame += 12;
      quiet_frames(frame, 26);
      frame += 26;
    end
    drain();
    check(directed_seed.size() == 0, "window seed decisions left unevaluated");

    $display("seed test: K changing by commit under dense traffic");
    commit(last_release + 8, 4, 150);
    quiet_frames(frame, 40);
    frame += 40;
    commit(last_release + 12, 0, 150);
    random_block(frame, 45, 20, 1, 150);
    frame += 45;
    commit(last_release + 10, 4, 150);
    random_block(frame, 45, 20, 1, 150);
    frame += 45;
    commit(last_release + 9, 1, 150);
    random_block(frame, 45, 20, 1, 150);
    frame += 45;
    quiet_frames(frame, 16);
    frame += 16;
    drain();

    $display("seed test: full load and counter snapshot with clear");
    snapshot(1'b1);
    check_counters(model.overflow_seeds[0], model.overflow_seeds[1], model.overflow_frames);
    model.clear_counters();
    overflow_events  = 0;
    overflow_outputs = 0;
    commit(last_release + 6, 4, 100);
    quiet_frames(frame, 40);
    frame += 40;
    full_load(frame, 40, 5, 4);
    frame += 40;
    commit(last_release + 6, 1, 100);
    quiet_frames(frame, 40);
    frame += 40;
    full_load(frame, 30, 2, 10);
    frame += 30;
    commit(last_release + 6, 0, 100);
    quiet_frames(frame, 40);
    frame += 40;
    full_load(frame, 30, 1, 20);
    frame += 30;
    quiet_frames(frame, 16);
    frame += 16;
    drain();
    bottom = model.overflow_seeds[0];
    top = model.overflow_seeds[1];
    frames = model.overflow_frames;
    check(frames > 0, "full load produced no overflow");

    // A clear alone leaves the snapshot copy as it was
    snapshot(1'b0);
    check_counters(bottom, top, frames);
    check(overflow_events == overflow_outputs, $sformatf(
          "%0d overflow event pulses for %0d overflowed half-frames",
          overflow_events,
          overflow_outputs
          ));
    wait_phase0();
    mon_clear = 1'b1;
    model.clear_counters();
    check_counters(bottom, top, frames);
    snapshot(1'b0);
    check_counters(0, 0, 0);

    $display("seed test: random dense load with alignment errors");
    commit(last_release + 6, 4, 100);
    quiet_frames(frame, 40);
    frame += 40;
    for (int i = 0; i < 120; i++) begin
      release_frame(frame + i, random_hits(35, (i / 10) % 4, 100, 15));
    end
    frame += 120;
    quiet_frames(frame, 16);
    frame += 16;
    drain();
    snapshot(1'b0);
    check_counters(model.overflow_seeds[0], model.overflow_seeds[1], model.overflow_frames);

    $display("seed test: pauses and a gap in the released frames");
    random_block(frame, 20, 10, 1, 100);
    frame += 20;
    idle_frames(7);
    random_block(frame, 20, 10, 1, 100);
    frame += 20 + 9;
    random_block(frame, 20, 10, 1, 100);
    frame += 20;
    quiet_frames(frame, 16);
    frame += 16;
    drain();

    $display("seed test: reset in mid-traffic, release in the first cycle after it");
    random_block(frame, 20, 15, 1, 100);
    frame += 20;
    apply_reset(5);
    while (phase != 1'b0) tick();
    repeat (REL_LAG) tick();
    frame += 1000;
    rst_n = 1'b1;
    drive_release(frame, random_hits(15, 1, 100, 6));
    frame += 1;
    random_block(frame, 40, 15, 1, 100);
    frame += 40;
    quiet_frames(frame, 16);
    frame += 16;
    drain();
    snapshot(1'b0);
    check_counters(model.overflow_seeds[0], model.overflow_seeds[1], model.overflow_frames);

    check(seed_checked > 0 && compact_checked > 0, "no outputs were compared");
    $display("seed test: %0d seed and %0d compact half-frames compared", seed_checked,
             compact_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "seed test failed");
    $finish;
  end

endmodule

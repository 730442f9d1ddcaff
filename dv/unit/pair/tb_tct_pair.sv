// Pair trigger unit test

module tb_tct_pair;
  import tct_pkg::*;
  import tct_pair_ref_pkg::*;

  // Commit window as the unit sees it, in frames around C
  localparam int COMMIT_LEAD = 53;
  localparam int COMMIT_TAIL = 28;
  localparam int LATENCY_LIMIT = 8;
  localparam int DRAIN_CYCLES = 32;
  localparam int MAX_REPORTS = 30;
  localparam int START_FRAME = 65500;
  localparam int E_MAX = (1 << SUM_W) - 1;
  localparam int ANGLE_LIMIT = 23040;
  localparam longint SXY_LIMIT = (64'sd1 <<< (SXY_W - 1)) - 1;

  typedef struct {
    pair_out_t out;
    longint    cycle;
  } pending_out_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  frame_t in_frame = '0;
  logic in_top = 1'b0;
  logic [MAX_CLUSTERS-1:0] in_cluster_valid = '0;
  cluster_t [MAX_CLUSTERS-1:0] in_cluster = '0;
  position_t [MAX_CLUSTERS-1:0] in_position = '0;
  cfg_t cfg;
  logic commit_pending = 1'b0;
  frame_t commit_frame = '0;
  logic out_valid;
  frame_t out_frame;
  logic [NUM_PAIRS-1:0] out_fire;
  record_t [NUM_PAIRS-1:0] out_record;

  pair_ref model;
  pending_out_t expected[$];
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int reset_cycles = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int fire_count[NUM_PAIRS];
  int frames_checked = 0;
  int edist_float_checks = 0;
  frame_t frame = frame_t'(START_FRAME);
  logic commit_requested = 1'b0;
  frame_t commit_target = '0;
  logic shadow_noise = 1'b1;
  // Expectations worked out by hand, [frame][instance]
  logic hand_expect[int][int];
  record_t hand_record[int][int];

  always #1 clk = ~clk;

  tct_pair u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (in_valid),
      .i_frame         (in_frame),
      .i_top           (in_top),
      .i_cluster_valid (in_cluster_valid),
      .i_cluster       (in_cluster),
      .i_position      (in_position),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (out_valid),
      .o_frame         (out_frame),
      .o_fire          (out_fire),
      .o_record        (out_record)
  );

  // Count one check
  function automatic void check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // Compare one output with the expectation worked out by hand, when there is one
  function automatic void check_worked_out(pair_out_t out, int i);
    int at;
    at = int'(out.frame);
    if (hand_expect.exists(at) && hand_expect[at].exists(i)) begin
      check(out_fire[i] == hand_expect[at][i] && out.fire[i] == hand_expect[at][i], $sformatf(
            "frame %0d instance %0d: fire %0d, model %0d, worked out %0d",
            at,
            i,
            out_fire[i],
            out.fire[i],
            hand_expect[at][i]
            ));
    end
    if (hand_record.exists(at) && hand_record[at].exists(i)) begin
      check(out_record[i] == hand_record[at][i] && out.rec[i] == hand_record[at][i], $sformatf(
            "frame %0d instance %0d: record %016h, model %016h, worked out %016h",
            at,
            i,
            out_record[i],
            out.rec[i],
            hand_record[at][i]
            ));
    end
  endfunction

  // Compare every frame decision with the model and the hand expectations
  always @(posedge clk) begin
    cycle++;
    if (out_valid) begin
      if (expected.size() == 0) begin
        check(1'b0, $sformatf("unexpected output frame %0d", out_frame));
      end else begin
        pending_out_t item;
        int latency;
        item = expected.pop_front();
        latency = int'(cycle - item.cycle);
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        frames_checked++;
        check(out_frame == item.out.frame, $sformatf(
              "order: got frame %0d, expected frame %0d", out_frame, item.out.frame));
        check(latency <= LATENCY_LIMIT, $sformatf(
              "frame %0d: latency %0d cycles", item.out.frame, latency));
        for (int i = 0; i < NUM_PAIRS; i++) begin
          check(out_fire[i] == item.out.fire[i], $sformatf(
                "frame %0d instance %0d: fire %0d, expected %0d",
                item.out.frame,
                i,
                out_fire[i],
                item.out.fire[i]
                ));
          check(out_record[i] == item.out.rec[i], $sformatf(
                "frame %0d instance %0d: record %016h, expected %016h",
                item.out.frame,
                i,
                out_record[i],
                item.out.rec[i]
                ));
          if (out_fire[i]) fire_count[i]++;
          check_worked_out(item.out, i);
        end
        hand_expect.delete(int'(item.out.frame));
        hand_record.delete(int'(item.out.frame));
      end
    end else if (expected.size() > 0 && cycle - expected[0].cycle > LATENCY_LIMIT) begin
      check(1'b0, $sformatf("frame %0d: no output", expected[0].out.frame));
      void'(expected.pop_front());
    end
    if (!rst_n) begin
      if (reset_cycles > 0) begin
        check(!out_valid && out_fire == '0, "output during reset");
      end
      reset_cycles <= reset_cycles + 1;
      // Frames still in the pipeline are lost
      while (expected.size() > 0 && expected[$].cycle + LATENCY_LIMIT > cycle) begin
        void'(expected.pop_back());
      end
    end else begin
      reset_cycles <= 0;
    end
  end

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic cfg_t random_cfg();
    logic [$bits(cfg_t)+31:0] noise;
    for (int i = 0; i < $bits(cfg_t); i += 32) begin
      noise[i+:32] = $urandom();
    end
    return cfg_t'(noise[$bits(cfg_t)-1:0]);
  endfunction

  function automatic cfg_pair_t reset_pair();
    cfg_t defaults;
    defaults = cfg_reset();
    return defaults.pair[0];
  endfunction

  // Parameters that let every cut pass
  function automatic cfg_pair_t open_pair();
    cfg_pair_t p;
    p = reset_pair();
    p.enable = 1'b1;
    p.sum_enable = 1'b1;
    p.diff_enable = 1'b1;
    p.edist_enable = 1'b1;
    p.coplanar_enable = 1'b1;
    p.window = 3'd4;
    return p;
  endfunction

  function automatic cfg_pair_t random_params();
    cfg_pair_t p;
    p = reset_pair();
    p.enable = $urandom_range(7, 0) != 0;
    p.sum_enable = 1'($urandom());
    p.diff_enable = 1'($urandom());
    p.edist_enable = 1'($urandom());
    p.coplanar_enable = 1'($urandom());
    p.emin = sum_t'($urandom_range(300, 0));
    p.emax = ($urandom_range(3, 0) == 0) ? sum_t'($urandom_range(4000, int'(p.emin))) : '1;
    p.nmin = NHIT_W'($urandom_range(5, 0));
    p.sum_min = PAIR_SUM_W'($urandom_range(3000, 0));
    p.sum_max = PAIR_SUM_W'($urandom_range(8000, int'(p.sum_min)));
    p.diff_max = sum_t'($urandom_range(3000, 0));
    p.edist_f = ($urandom_range(7, 0) == 0) ? '1 : EDIST_F_W'($urandom_range(4096, 0));
    p.edist_threshold = sum_t'($urandom_range(4000, 0));
    p.coplanar_max = ANGLE_W'($urandom_range(800, 0));
    p.window = K_W'($urandom_range(7, 0));
    return p;
  endfunction

  function automatic ref_cluster_t make_cluster(int energy, int nhits, longint sx, longint sy,
                                                int angle);
    ref_cluster_t c;
    c.valid = 1'b1;
    c.energy = clamp(energy, 1, E_MAX);
    c.nhits = clamp(nhits, 0, 15);
    c.sx = sx;
    c.sy = sy;
    c.angle = clamp(angle, -(1 << (ANGLE_W - 1)), (1 << (ANGLE_W - 1)) - 1);
    c.align_err = $urandom_range(7, 0) == 0;
    return c;
  endfunction

  // Cluster at (x, y) mm
  function automatic ref_cluster_t cluster_at(int energy, real x, real y, int angle);
    return make_cluster(energy, 9, longint'(x * 16.0 * energy), longint'(y * 16.0 * energy), angle);
  endfunction

  function automatic ref_cluster_t no_cluster();
    ref_cluster_t c;
    c = make_cluster(1, 0, 0, 0, 0);
    c.valid = 1'b0;
    return c;
  endfunction

  function automatic ref_frame_t empty_frame();
    ref_frame_t f;
    for (int h = 0; h < 2; h++) begin
      for (int s = 0; s < MAX_CLUSTERS; s++) begin
        f.cluster[h][s] = no_cluster();
      end
    end
    return f;
  endfunction

  // Energy near the cut values of a random instance
  function automatic int random_energy();
    cfg_pair_t p;
    p = model.active[$urandom_range(NUM_PAIRS-1, 0)];
    case ($urandom_range(
        7, 0
    ))
      0: return int'(p.emin) + $urandom_range(2, 0) - 1;
      1: return int'(p.edist_threshold) - $urandom_range(100, 0);
      2: return 100 * $urandom_range(10, 1);
      3: return $urandom_range(E_MAX, 1);
      default: return $urandom_range(3000, 1);
    endcase
  endfunction

  function automatic ref_cluster_t random_cluster(logic top, int angle_values);
    int     energy;
    longint sx;
    longint sy;
    int     angle;
    real    x;
    real    y;
    energy = random_energy();
    x = real'($urandom_range(9200, 0)) / 10.0 - 460.0;
    y = real'($urandom_range(1060, 0)) / 10.0 + 17.0;
    if (!top) y = -y;
    sx = longint'(x * 16.0 * energy) + longint'($urandom_range(16, 0)) - 8;
    sy = longint'(y * 16.0 * energy) + longint'($urandom_range(16, 0)) - 8;
    // Extreme sums exercise the full width of the squares
    if ($urandom_range(15, 0) == 0) begin
      sx = $urandom_range(1, 0) ? SXY_LIMIT - longint'($urandom_range(3, 0)) :
          -SXY_LIMIT - 1 + longint'($urandom_range(3, 0));
      sy = $urandom_range(1, 0) ? SXY_LIMIT : -SXY_LIMIT - 1;
    end
    if (angle_values > 0) begin
      angle = 1000 * $urandom_range(angle_values - 1, 0) - 4000;
    end else begin
      angle = $urandom_range(3 * ANGLE_LIMIT / 4, 0) - 3 * ANGLE_LIMIT / 8 +
          (top ? 0 : $urandom_range(800, 0) - 400);
    end
    return make_cluster(energy, $urandom_range(9, 0), sx, sy, angle);
  endfunction

  function automatic ref_frame_t random_frame_data(int top_count, int bottom_count,
                                                   int angle_values);
    ref_frame_t f;
    f = empty_frame();
    for (int s = 0; s < MAX_CLUSTERS; s++) begin
      if (s < top_count || (top_count < 0 && $urandom_range(1, 0))) begin
        f.cluster[HALF_TOP][s] = random_cluster(1'b1, angle_values);
      end
      if (s < bottom_count || (bottom_count < 0 && $urandom_range(1, 0))) begin
        f.cluster[HALF_BOTTOM][s] = random_cluster(1'b0, angle_values);
      end
    end
    return f;
  endfunction

  // Compare the integer energy-distance rule with a floating-point evaluation
  function automatic void check_edist_rule(ref_cluster_t c);
    for (int i = 0; i < NUM_PAIRS; i++) begin
      real margin;
      margin = edist_margin(model.active[i], c);
      if (margin > 1.0e-6 || margin < -1.0e-6) begin
        edist_float_checks++;
        check(edist_bit(model.active[i], c) == (margin > 0.0), $sformatf(
              "energy-distance rule: E %0d SX %0d SY %0d F %0d H %0d, margin %f",
              c.energy,
              c.sx,
              c.sy,
              model.active[i].edist_f,
              model.active[i].edist_threshold,
              margin
              ));
      end
    end
  endfunction

  // Drive one half
  task automatic send_half(logic top, ref_frame_t data);
    @(negedge clk);
    in_valid = 1'b1;
    in_frame = frame;
    in_top   = top;
    for (int s = 0; s < MAX_CLUSTERS; s++) begin
      ref_cluster_t c;
      cluster_t     cluster;
      position_t    position;
      c = data.cluster[top][s];
      cluster = '0;
      cluster.frame = frame;
      cluster.top = top;
      cluster.col = COL_W'($urandom_range(COLS - 1, 0));
      cluster.row = top ? ROW_W'($urandom_range(ROWS - 1, HALF_ROWS)) :
          ROW_W'($urandom_range(HALF_ROWS - 1, 0));
      cluster.energy = sum_t'(c.energy);
      cluster.nhits = NHIT_W'(c.nhits);
      cluster.colsum = {$urandom(), $urandom()};
      cluster.rowsum = {$urandom(), $urandom()};
      cluster.align_err = c.align_err;
      cluster.overflow = 1'($urandom());
      position = '0;
      position.sx = SXY_W'(c.sx);
      position.sy = SXY_W'(c.sy);
      position.x = XY_W'($urandom());
      position.y = XY_W'($urandom());
      position.radius = RADIUS_W'($urandom());
      position.angle = ANGLE_W'(c.angle);
      in_cluster_valid[s] = c.valid;
      in_cluster[s] = cluster;
      in_position[s] = position;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_cluster_valid = '0;
    end
  endtask

  function automatic logic reached(frame_t at, frame_t target);
    frame_t distance;
    distance = at - target;
    return !distance[FRAME_W-1];
  endfunction

  // Drive one frame, top half first, and run the commit window
  task automatic send_frame(ref_frame_t data);
    pending_out_t item;
    if (commit_requested && !commit_pending && reached(
            frame, frame_t'(commit_target - COMMIT_LEAD)
        )) begin
      commit_pending = 1'b1;
      commit_frame   = commit_target;
    end
    if (commit_pending && reached(frame, frame_t'(commit_target + COMMIT_TAIL))) begin
      commit_pending   = 1'b0;
      commit_requested = 1'b0;
    end
    if (shadow_noise && !commit_requested) begin
      cfg = random_cfg();
    end
    send_half(1'b1, data);
    model.commit(frame, commit_pending, commit_frame, cfg);
    for (int h = 0; h < 2; h++) begin
      for (int s = 0; s < MAX_CLUSTERS; s++) begin
        if (data.cluster[h][s].valid) check_edist_rule(data.cluster[h][s]);
      end
    end
    send_half(1'b0, data);
    item.out   = model.evaluate(frame, data);
    item.cycle = cycle + 1;
    expected.push_back(item);
    frame++;
  endtask

  // Frames that are never evaluated
  task automatic skip_frames(int count);
    frame = frame_t'(frame + count);
  endtask

  task automatic empty_frames(int count);
    repeat (count) send_frame(empty_frame());
  endtask

  task automatic random_frames(int count, int top_count = -1, int bottom_count = -1,
                               int angle_values = 0);
    repeat (count) begin
      send_frame(random_frame_data(top_count, bottom_count, angle_values));
      if ($urandom_range(15, 0) == 0) idle($urandom_range(6, 1));
      if ($urandom_range(31, 0) == 0) skip_frames($urandom_range(6, 1));
    end
  endtask

  // Finish the open commit with empty frames
  task automatic finish_commit();
    while (commit_requested) begin
      send_frame(empty_frame());
    end
  endtask

  // Load new parameters through a commit whose window starts at the next frame
  task automatic request_commit(cfg_pair_t params[NUM_PAIRS]);
    finish_commit();
    foreach (params[i]) begin
      cfg.pair[i] = params[i];
    end
    commit_requested = 1'b1;
    commit_target = frame_t'(frame + COMMIT_LEAD);
  endtask

  task automatic commit_now(cfg_pair_t params[NUM_PAIRS]);
    request_commit(params);
    while (commit_requested && frame != commit_target) begin
      send_frame(empty_frame());
    end
    empty_frames(WINDOW_LIMIT + 1);
  endtask

  task automatic drain();
    idle(DRAIN_CYCLES);
    check(expected.size() == 0, $sformatf("%0d outputs missing", expected.size()));
    expected.delete();
  endtask

  task automatic expect_fire(frame_t at, logic [NUM_PAIRS-1:0] fire);
    for (int i = 0; i < NUM_PAIRS; i++) begin
      hand_expect[int'(at)][i] = fire[i];
    end
  endtask

  task automatic report(string section);
    $display("%s: %0d passed, %0d failed so far, frame %0d", section, passed, failed, frame);
  endtask

  // Reset values fire nothing, and the shadow is ignored outside a commit
  task automatic test_reset_values();
    random_frames(100, MAX_CLUSTERS, MAX_CLUSTERS);
    drain();
    for (int i = 0; i < NUM_PAIRS; i++) begin
      check(fire_count[i] == 0, $sformatf("instance %0d fired at reset values", i));
    end
    report("reset values");
  endtask

  // Pairs at the window limit and one frame beyond, in both orders and in one frame
  task automatic test_window();
    cfg_pair_t  params[NUM_PAIRS];
    ref_frame_t data;
    frame_t     start;
    foreach (params[i]) params[i] = open_pair();
    params[0].window = 3'd4;
    params[1].window = 3'd0;
    params[2].window = 3'd3;
    params[3].window = 3'd7;
    commit_now(params);

    for (int gap = 0; gap <= 5; gap++) begin
      for (int top_first = 0; top_first < 2; top_first++) begin
        logic [NUM_PAIRS-1:0] fire;
        start = frame;
        data  = empty_frame();
        if (top_first) data.cluster[HALF_TOP][1] = cluster_at(500, 100.0, 50.0, 100);
        else data.cluster[HALF_BOTTOM][2] = cluster_at(500, 100.0, -50.0, 100);
        if (gap == 0) begin
          data.cluster[HALF_TOP][1] = cluster_at(500, 100.0, 50.0, 100);
          data.cluster[HALF_BOTTOM][2] = cluster_at(500, 100.0, -50.0, 100);
        end
        send_frame(data);
        if (gap > 0) begin
          empty_frames(gap - 1);
          data = empty_frame();
          if (top_first) data.cluster[HALF_BOTTOM][3] = cluster_at(700, -20.0, -40.0, 90);
          else data.cluster[HALF_TOP][0] = cluster_at(700, -20.0, 40.0, 90);
          send_frame(data);
        end
        // The window limits are 4, 0, 3 and 7 acting as 4
        fire[0] = gap <= 4;
        fire[1] = gap == 0;
        fire[2] = gap <= 3;
        fire[3] = gap <= 4;
        expect_fire(frame_t'(start + gap), fire);
        empty_frames(5);
      end
    end

    // A pause between the frames does not age the buffer
    data = empty_frame();
    data.cluster[HALF_TOP][3] = cluster_at(800, 10.0, 30.0, 0);
    start = frame;
    send_frame(data);
    idle(20);
    data = empty_frame();
    data.cluster[HALF_BOTTOM][0] = cluster_at(900, 10.0, -30.0, 0);
    skip_frames(2);
    send_frame(data);
    expect_fire(frame_t'(start + 3), 4'b1101);
    empty_frames(5);

    // Full frames at the limit, with gaps of never evaluated frames
    for (int round = 0; round < 20; round++) begin
      send_frame(random_frame_data(MAX_CLUSTERS, MAX_CLUSTERS, 0));
      skip_frames($urandom_range(5, 0));
    end
    drain();
    report("window limits");
  endtask

  // Every pair of full frames, under random cuts
  task automatic test_full_load();
    cfg_pair_t params        [NUM_PAIRS];
    int        formed_before;
    int        frames;
    for (int round = 0; round < 6; round++) begin
      foreach (params[i]) begin
        params[i] = random_params();
        params[i].window = 3'd4;
      end
      // Equal angles only, so that the first passing pair moves through the order
      params[round%NUM_PAIRS].coplanar_enable = 1'b1;
      params[round%NUM_PAIRS].coplanar_max = '0;
      commit_now(params);
      empty_frames(1);
      formed_before = model.pairs_formed;
      frames = 60;
      repeat (frames) begin
        send_frame(random_frame_data(MAX_CLUSTERS, MAX_CLUSTERS, 12));
      end
      // Every frame after the first four forms 128 buffered and 16 same-frame pairs
      check(model.pairs_formed - formed_before == 144 * frames - 32 * (4 + 3 + 2 + 1), $sformatf(
            "model formed %0d pairs in %0d full frames", model.pairs_formed - formed_before, frames
            ));
      drain();
    end
    report("full load");
  endtask

  // Full frames in which exactly one pair is coplanar, for every place of that pair
  // in the order. Instance 0 must form it once and record its dt and slots.
  task automatic test_pair_places();
    cfg_pair_t params [NUM_PAIRS];
    int        places;
    foreach (params[i]) begin
      params[i] = reset_pair();
    end
    params[0] = open_pair();
    params[0].coplanar_max = '0;
    commit_now(params);
    places = 0;
    for (int new_top = 1; new_top >= 0; new_top--) begin
      for (int j = 0; j < MAX_CLUSTERS; j++) begin
        for (int dt = 1 - new_top; dt <= WINDOW_LIMIT; dt++) begin
          for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
            frame_t last;
            int     top_slot;
            int     bottom_slot;
            last = frame_t'(frame + WINDOW_LIMIT);
            top_slot = new_top ? j : slot;
            bottom_slot = new_top ? slot : j;
            // Frames t-4 to t with a distinct angle on every cluster
            for (int age = WINDOW_LIMIT; age >= 0; age--) begin
              ref_frame_t data;
              for (int h = 0; h < 2; h++) begin
                for (int s = 0; s < MAX_CLUSTERS; s++) begin
                  data.cluster[h][s] = cluster_at(400 + 10 * s, 10.0, h ? 30.0 : -30.0,
                                                  ((age * 2 + h) * MAX_CLUSTERS + s) * 100);
                  data.cluster[h][s].align_err = 1'b0;
                end
              end
              // The one coplanar pair, of a cluster of t and one of t-dt
              if (age == 0) begin
                data.cluster[new_top][j].angle = 20000;
              end
              if (age == dt) begin
                data.cluster[!new_top][slot].angle = 20000;
              end
              send_frame(data);
            end
            expect_fire(last, 4'b0001);
            hand_record[int'(last)][0] =
                pair_record(3'd0, 5'b11111, 3'(dt), 2'(top_slot), 2'(bottom_slot), last, 1'b0);
            empty_frames(WINDOW_LIMIT + 1);
            places++;
          end
        end
      end
    end
    check(places == 144, $sformatf("%0d places of a pair swept", places));
    drain();
    report("pair places");
  endtask

  // Energy-distance exactly at its boundary and one step either side
  task automatic test_edist_boundary();
    cfg_pair_t  params         [NUM_PAIRS];
    ref_frame_t data;
    int         thresholds     [        3] = '{299, 300, 301};
    int         factors        [        3] = '{1023, 1024, 1025};
    logic       expected_first;

    for (int sweep = 0; sweep < 2; sweep++) begin
      for (int step = 0; step < 3; step++) begin
        foreach (params[i]) begin
          params[i] = open_pair();
          params[i].sum_enable = 1'b0;
          params[i].diff_enable = 1'b0;
          params[i].coplanar_enable = 1'b0;
          params[i].edist_f = 16'd1024;
          params[i].edist_threshold = 17'd300;
        end
        // Instance 0 varies the threshold or the factor, 1 checks the lower cluster
        // only, 2 has the cut off and 3 checks the top cluster on equal energy
        if (sweep == 0) params[0].edist_threshold = sum_t'(thresholds[step]);
        else params[0].edist_f = EDIST_F_W'(factors[step]);
        params[1].edist_threshold = sum_t'(thresholds[step]);
        params[2].edist_enable = 1'b0;
        params[2].edist_threshold = 17'd100000;
        params[3].edist_threshold = sum_t'(thresholds[step]);
        commit_now(params);
        expected_first = (sweep == 0) ? step != 2 : step != 0;

        // (30, 40) mm at E = 100 is 50 mm from the beam axis
        data = empty_frame();
        data.cluster[HALF_BOTTOM][1] = make_cluster(100, 9, 48000, 64000, 0);
        data.cluster[HALF_TOP][2] = make_cluster(5000, 9, 0, 16 * 5000 * 20, 0);
        send_frame(data);
        expect_fire(frame_t'(frame - 1), {step != 2, 1'b1, step != 2, expected_first});
        empty_frames(5);

        // The same cluster in the top half, against an equal-energy bottom cluster
        data = empty_frame();
        data.cluster[HALF_TOP][0] = make_cluster(100, 9, -48000, 64000, 0);
        data.cluster[HALF_BOTTOM][0] = make_cluster(100, 9, 0, -16 * 100 * 500, 0);
        send_frame(data);
        expect_fire(frame_t'(frame - 1), {step != 2, 1'b1, step != 2, expected_first});
        empty_frames(5);
      end
    end

    // Random clusters near the boundary of random parameters
    for (int round = 0; round < 4; round++) begin
      foreach (params[i]) begin
        params[i] = random_params();
        params[i].edist_enable = 1'b1;
      end
      commit_now(params);
      random_frames(60);
      drain();
    end
    report("energy-distance");
  endtask

  // Coplanarity at its limit and one step beyond
  task automatic test_coplanar();
    cfg_pair_t  params[NUM_PAIRS];
    ref_frame_t data;
    foreach (params[i]) begin
      params[i] = open_pair();
      params[i].coplanar_max = 16'd2560;
    end
    params[1].coplanar_max = 16'd2559;
    params[2].coplanar_enable = 1'b0;
    params[3].coplanar_max = 16'hFFFF;
    commit_now(params);
    for (int step = 0; step < 2; step++) begin
      data = empty_frame();
      data.cluster[HALF_TOP][0] = cluster_at(600, 50.0, 50.0, 1000);
      data.cluster[HALF_BOTTOM][3] = cluster_at(600, -50.0, -50.0, -1560 - step);
      send_frame(data);
      expect_fire(frame_t'(frame - 1), {1'b1, 1'b1, 1'b0, step == 0});
      empty_frames(5);
    end

    // Extreme angles give the largest difference
    data = empty_frame();
    data.cluster[HALF_TOP][0] = cluster_at(600, 50.0, 50.0, 32767);
    data.cluster[HALF_BOTTOM][0] = cluster_at(600, 50.0, -50.0, -32768);
    send_frame(data);
    expect_fire(frame_t'(frame - 1), 4'b1100);
    empty_frames(5);
    drain();
    report("coplanarity");
  endtask

  // Pairs that straddle a commit changing F, the threshold and the energy cuts
  task automatic test_commit_straddle();
    cfg_pair_t  old_params[NUM_PAIRS];
    cfg_pair_t  new_params[NUM_PAIRS];
    ref_frame_t data;
    frame_t     target;
    foreach (old_params[i]) begin
      old_params[i] = open_pair();
      old_params[i].sum_enable = 1'b0;
      old_params[i].diff_enable = 1'b0;
      old_params[i].coplanar_enable = 1'b0;
      old_params[i].edist_enable = 1'b0;
    end
    // Instance 0: F 5.5 to 2.0 MeV/mm at H 350, so 375 passes and 200 fails
    old_params[0].edist_enable = 1'b1;
    old_params[0].edist_f = 16'd1408;
    old_params[0].edist_threshold = 17'd350;
    // Instance 1: EMIN 50 to 150
    old_params[1].emin = 17'd50;
    // Instance 2: F 5.5 to 8.0 MeV/mm at H 400, so 375 fails and 500 passes
    old_params[2].edist_enable = 1'b1;
    old_params[2].edist_f = 16'd1408;
    old_params[2].edist_threshold = 17'd400;
    // Instance 3: threshold 300 to 1000 and EMAX 20000 to 900
    old_params[3].edist_enable = 1'b1;
    old_params[3].edist_f = 16'd1408;
    old_params[3].edist_threshold = 17'd300;
    old_params[3].emax = 17'd20000;
    commit_now(old_params);

    new_params = old_params;
    new_params[0].edist_f = 16'd512;
    new_params[1].emin = 17'd150;
    new_params[2].edist_f = 16'd2048;
    new_params[3].edist_threshold = 17'd1000;
    new_params[3].emax = 17'd900;
    request_commit(new_params);
    target = commit_target;
    while (frame != frame_t'(target - 2)) send_frame(empty_frame());

    // C-2: a low bottom cluster 50 mm out, C-1: a high top cluster
    data = empty_frame();
    data.cluster[HALF_BOTTOM][0] = make_cluster(100, 9, 48000, -64000, 0);
    send_frame(data);
    data = empty_frame();
    data.cluster[HALF_TOP][1] = make_cluster(1000, 9, 0, 16 * 1000 * 30, 0);
    send_frame(data);
    // C: nothing, C+1: a high top cluster pairs with the buffered cluster of C-2
    send_frame(empty_frame());
    data = empty_frame();
    data.cluster[HALF_TOP][2] = make_cluster(950, 9, 0, 16 * 950 * 30, 0);
    send_frame(data);
    expect_fire(frame_t'(target - 1), 4'b1011);
    expect_fire(target, 4'b0000);
    expect_fire(frame_t'(target + 1), 4'b0100);
    finish_commit();
    drain();

    // Random pairs straddling random commits
    for (int round = 0; round < 4; round++) begin
      foreach (new_params[i]) new_params[i] = random_params();
      request_commit(new_params);
      target = commit_target;
      while (frame != frame_t'(target - 6)) send_frame(empty_frame());
      random_frames(12, -1, -1, 0);
      finish_commit();
      drain();
    end
    report("commit straddle");
  endtask

  // Reset in mid-traffic, also between the halves of a frame
  task automatic test_reset();
    cfg_pair_t params[NUM_PAIRS];
    for (int round = 0; round < 4; round++) begin
      foreach (params[i]) params[i] = random_params();
      commit_now(params);
      random_frames(20, MAX_CLUSTERS, MAX_CLUSTERS);
      if (round % 2 == 1) begin
        send_half(1'b1, random_frame_data(MAX_CLUSTERS, MAX_CLUSTERS, 0));
        frame++;
      end
      @(negedge clk);
      rst_n = 1'b0;
      in_valid = 1'b0;
      in_cluster_valid = '0;
      commit_pending = 1'b0;
      commit_requested = 1'b0;
      cfg = cfg_reset();
      model.reset();
      idle(1 + round);
      rst_n = 1'b1;
      // A commit already pending at the first frame lets pairs fire at once, so a
      // cluster from before the reset would show
      if (round % 2 == 0) begin
        foreach (params[i]) begin
          params[i]   = open_pair();
          cfg.pair[i] = params[i];
        end
        commit_requested = 1'b1;
        commit_target = frame;
        commit_pending = 1'b1;
        commit_frame = frame;
      end
      // Traffic resumes in the first cycle after reset
      send_frame(random_frame_data(MAX_CLUSTERS, MAX_CLUSTERS, 0));
      random_frames(10, MAX_CLUSTERS, MAX_CLUSTERS);
      foreach (params[i]) params[i] = open_pair();
      commit_now(params);
      random_frames(20, MAX_CLUSTERS, MAX_CLUSTERS);
      drain();
    end
    report("reset");
  endtask

  // Long random traffic with random commits
  task automatic test_random();
    cfg_pair_t params[NUM_PAIRS];
    for (int round = 0; round < 8; round++) begin
      foreach (params[i]) params[i] = random_params();
      request_commit(params);
      random_frames(120, -1, -1, (round % 2 == 0) ? 0 : 20);
      finish_commit();
    end
    drain();
    report("random traffic");
  endtask

  initial begin
    int seed;
    // The simulator seed applies unless +seed=N is given
    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new();
    cfg   = cfg_reset();
    foreach (fire_count[i]) fire_count[i] = 0;
    $display("tb_tct_pair: %0d instances", NUM_PAIRS);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    shadow_noise = 1'b0;
    test_window();
    test_coplanar();
    test_edist_boundary();
    test_full_load();
    test_pair_places();
    test_commit_straddle();
    shadow_noise = 1'b1;
    test_random();
    test_reset();

    check(hand_expect.size() == 0, $sformatf("%0d worked-out frames not seen", hand_expect.size()));
    for (int i = 0; i < NUM_PAIRS; i++) begin
      check(fire_count[i] > 20, $sformatf("instance %0d fired only %0d times", i, fire_count[i]));
    end
    $display("frames checked %0d, energy-distance rule checks %0d", frames_checked,
             edist_float_checks);
    $display("latency %0d to %0d cycles", latency_min, latency_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_tct_pair: %0d checks failed", failed);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tct_pair: timed out");
  end

endmodule

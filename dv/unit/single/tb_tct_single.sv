// Singles trigger unit test

module tb_tct_single;
  import tct_pkg::*;
  import tct_single_ref_pkg::*;

  // Commit window as the unit sees it, in frames around C
  localparam int COMMIT_LEAD = 53;
  localparam int COMMIT_TAIL = 28;
  localparam int DRAIN_CYCLES = 64;
  localparam int MAX_REPORTS = 30;
  localparam int START_FRAME = 65000;

  typedef cluster_t cluster_list_t[MAX_CLUSTERS];

  typedef struct {
    single_out_t out;
    longint      cycle;
  } pending_out_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  frame_t in_frame = '0;
  logic in_top = 1'b0;
  logic [MAX_CLUSTERS-1:0] in_cluster_valid = '0;
  cluster_t [MAX_CLUSTERS-1:0] in_cluster = '0;
  hodo_flags_t [MAX_CLUSTERS-1:0] in_hodo = '0;
  cfg_t cfg = '0;
  logic commit_pending = 1'b0;
  frame_t commit_frame = '0;
  logic out_valid;
  frame_t out_frame;
  logic out_top;
  logic [NUM_SINGLES-1:0] out_fire;
  record_t [NUM_SINGLES-1:0] out_record;

  single_ref model;
  pending_out_t expected[$];
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int reset_cycles = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  frame_t frame = frame_t'(START_FRAME);
  logic commit_requested = 1'b0;
  frame_t commit_target = '0;
  logic shadow_noise = 1'b1;
  logic [COLS-1:0] covered_at_commit = '0;
  logic release_reset = 1'b0;

  always #1 clk = ~clk;

  tct_single u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (in_valid),
      .i_frame         (in_frame),
      .i_top           (in_top),
      .i_cluster_valid (in_cluster_valid),
      .i_cluster       (in_cluster),
      .i_hodo          (in_hodo),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (out_valid),
      .o_frame         (out_frame),
      .o_top           (out_top),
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

  // Compare every output half-frame with the model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (reset_cycles > 0) begin
        check(!out_valid, "o_valid during reset");
      end
      reset_cycles <= reset_cycles + 1;
    end else begin
      reset_cycles <= 0;
      if (out_valid) begin
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("unexpected output frame %0d top %0d", out_frame, out_top));
        end else begin
          pending_out_t item;
          int latency;
          item = expected.pop_front();
          latency = int'(cycle - item.cycle);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          check(out_frame == item.out.frame && out_top == item.out.top, $sformatf(
                "order: got frame %0d top %0d, expected frame %0d top %0d",
                out_frame,
                out_top,
                item.out.frame,
                item.out.top
                ));
          for (int i = 0; i < NUM_SINGLES; i++) begin
            check(out_fire[i] == item.out.fire[i], $sformatf(
                  "frame %0d top %0d instance %0d: fire %0d, expected %0d",
                  item.out.frame,
                  item.out.top,
                  i,
                  out_fire[i],
                  item.out.fire[i]
                  ));
            if (item.out.fire[i] && out_fire[i]) begin
              check(out_record[i] == item.out.rec[i], $sformatf(
                    "frame %0d top %0d instance %0d: record %016h, expected %016h",
                    item.out.frame,
                    item.out.top,
                    i,
                    out_record[i],
                    item.out.rec[i]
                    ));
            end
          end
        end
      end
    end
  end

  function automatic cfg_t random_cfg();
    logic [$bits(cfg_t)+31:0] noise;
    for (int i = 0; i < $bits(cfg_t); i += 32) begin
      noise[i+:32] = $urandom();
    end
    return cfg_t'(noise[$bits(cfg_t)-1:0]);
  endfunction

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int random_x();
    return col_to_x_ref($urandom_range(COLS - 1, 0));
  endfunction

  function automatic cluster_t make_cluster(logic top, int x, int energy, int nhits);
    cluster_t c;
    c = '0;
    c.colsum = {$urandom(), $urandom()};
    c.rowsum = {$urandom(), $urandom()};
    c.top = top;
    c.col = COL_W'(x_to_col(x));
    c.row = top ? ROW_W'($urandom_range(ROWS - 1, HALF_ROWS)) :
        ROW_W'($urandom_range(HALF_ROWS - 1, 0));
    c.energy = sum_t'(clamp(energy, 0, E_MAX));
    c.nhits = NHIT_W'(clamp(nhits, 0, 15));
    c.align_err = 1'($urandom());
    c.overflow = 1'($urandom());
    return c;
  endfunction

  // Cluster near the cut values of a random instance
  function automatic cluster_t random_cluster(logic top);
    cfg_single_t p;
    int x;
    int energy;
    int nhits;
    p = model.active[$urandom_range(NUM_SINGLES-1, 0)];
    if ($urandom_range(3, 0) == 0) begin
      p = cfg.single[$urandom_range(NUM_SINGLES-1, 0)];
    end
    x = random_x();
    if ($urandom_range(3, 0) == 0) begin
      x = int'($signed(p.xmin)) + $urandom_range(2, 0) - 1;
      if (x == 0 || x < -HALF_COLS || x > HALF_COLS) x = random_x();
    end
    case ($urandom_range(
        5, 0
    ))
      0: energy = int'(p.emin) + $urandom_range(2, 0) - 1;
      1: energy = int'(p.emax) + $urandom_range(2, 0) - 1;
      2: energy = clamp(int'(pde_threshold(p.pde, x)), -1, E_MAX + 1) + $urandom_range(2, 0) - 1;
      3: energy = $urandom_range(E_MAX, 0);
      default: energy = $urandom_range(2000, 0);
    endcase
    nhits = ($urandom_range(1, 0) == 0) ? int'(p.nmin) + $urandom_range(2, 0) - 1 :
        $urandom_range(9, 0);
    return make_cluster(top, x, energy, nhits);
  endfunction

  function automatic cfg_single_t random_params();
    cfg_single_t p;
    p = '0;
    p.enable = $urandom_range(7, 0) != 0;
    p.xmin_enable = 1'($urandom());
    p.pde_enable = 1'($urandom());
    p.l1_enable = $urandom_range(7, 0) == 0;
    p.l2_enable = $urandom_range(7, 0) == 0;
    p.l1l2_enable = $urandom_range(7, 0) == 0;
    p.l1l2x_enable = $urandom_range(7, 0) == 0;
    p.emin = sum_t'($urandom_range(3000, 0));
    p.emax = sum_t'($urandom_range(E_MAX, int'(p.emin)));
    p.nmin = NHIT_W'($urandom_range(6, 0));
    p.xmin = COL_W'($urandom_range(63, 0));
    p.pde[0] = COEF_W'($urandom_range(1 << 27, 0));
    p.pde[1] = COEF_W'($urandom_range(1 << 17, 0) - (1 << 16));
    p.pde[2] = COEF_W'($urandom_range(1 << 13, 0) - (1 << 12));
    p.pde[3] = COEF_W'($urandom_range(1 << 10, 0) - (1 << 9));
    return p;
  endfunction

  // Drive one half-frame and queue its expected output
  task automatic send_half(logic top, logic [MAX_CLUSTERS-1:0] valid, cluster_list_t clusters);
    pending_out_t item;
    @(negedge clk);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    if (commit_pending && frame == commit_frame) begin
      foreach (model.active[i]) begin
        model.active[i] = cfg.single[i];
      end
    end
    foreach (clusters[i]) begin
      clusters[i].frame = frame;
      clusters[i].top   = top;
    end
    in_valid = 1'b1;
    in_frame = frame;
    in_top = top;
    in_cluster_valid = valid;
    foreach (clusters[i]) begin
      in_cluster[i] = clusters[i];
    end
    if (rst_n) begin
      item.out   = model.evaluate(frame, top, valid, clusters);
      item.cycle = cycle;
      expected.push_back(item);
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_cluster_valid = '0;
    end
  endtask

  // Drive one frame, top half first, and run the commit window
  task automatic send_frame(logic [MAX_CLUSTERS-1:0] top_valid, cluster_list_t top_clusters,
                            logic [MAX_CLUSTERS-1:0] bottom_valid, cluster_list_t bottom_clusters);
    if (commit_requested && !commit_pending && frame == frame_t'(commit_target - COMMIT_LEAD)) begin
      commit_pending = 1'b1;
      commit_frame   = commit_target;
    end
    if (commit_pending && frame == frame_t'(commit_target + COMMIT_TAIL)) begin
      commit_pending   = 1'b0;
      commit_requested = 1'b0;
    end
    if (shadow_noise && !commit_requested) begin
      cfg = random_cfg();
    end
    send_half(1'b1, top_valid, top_clusters);
    send_half(1'b0, bottom_valid, bottom_clusters);
    frame++;
  endtask

  task automatic random_frame();
    cluster_list_t top_clusters;
    cluster_list_t bottom_clusters;
    logic [MAX_CLUSTERS-1:0] top_valid;
    logic [MAX_CLUSTERS-1:0] bottom_valid;
    foreach (top_clusters[i]) begin
      top_clusters[i] = random_cluster(1'b1);
      bottom_clusters[i] = random_cluster(1'b0);
    end
    top_valid = MAX_CLUSTERS'((1 << $urandom_range(MAX_CLUSTERS, 0)) - 1);
    bottom_valid = MAX_CLUSTERS'((1 << $urandom_range(MAX_CLUSTERS, 0)) - 1);
    send_frame(top_valid, top_clusters, bottom_valid, bottom_clusters);
  endtask

  task automatic random_frames(int count);
    repeat (count) random_frame();
  endtask

  // Finish the open commit with random traffic
  task automatic finish_commit();
    while (commit_requested) begin
      random_frame();
    end
  endtask

  // Load new parameters through a commit two frames ahead of its window
  task automatic request_commit(cfg_single_t params[NUM_SINGLES]);
    finish_commit();
    foreach (params[i]) begin
      cfg.single[i] = params[i];
    end
    commit_requested = 1'b1;
    commit_target = frame_t'(frame + COMMIT_LEAD + 2);
  endtask

  task automatic commit_now(cfg_single_t params[NUM_SINGLES]);
    request_commit(params);
    finish_commit();
  endtask

  task automatic drain();
    idle(DRAIN_CYCLES);
    check(expected.size() == 0, $sformatf("%0d outputs missing", expected.size()));
    expected.delete();
  endtask

  task automatic report(string section);
    $display("%s: %0d passed, %0d failed so far, frame %0d", section, passed, failed, frame);
  endtask

  // Reset values fire nothing and the shadow is ignored outside a commit
  task automatic test_reset_values();
    random_frames(200);
    drain();
    report("reset values");
  endtask

  // One cluster on each side of every cut value
  task automatic boundary_frames(cfg_single_t params[NUM_SINGLES]);
    for (int k = 0; k < NUM_SINGLES; k++) begin
      cfg_single_t p;
      int base_e;
      int base_n;
      int base_x;
      p = params[k];
      base_e = (int'(p.emin) + int'(p.emax)) / 2;
      base_n = clamp(int'(p.nmin) + 1, 0, 15);
      base_x = HALF_COLS;
      for (int cut = 0; cut < 4; cut++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          cluster_list_t top_clusters;
          cluster_list_t bottom_clusters;
          int energy;
          int nhits;
          int x;
          energy = base_e;
          nhits = base_n;
          x = base_x;
          case (cut)
            0: energy = int'(p.emin) + offset;
            1: energy = int'(p.emax) + offset;
            2: nhits = int'(p.nmin) + offset;
            default: x = int'($signed(p.xmin)) + offset;
          endcase
          if (energy < 0 || energy > E_MAX || nhits < 0 || nhits > 15) continue;
          if (x == 0) x = (offset < 0) ? -1 : 1;
          if (x < -HALF_COLS || x > HALF_COLS) continue;
          foreach (top_clusters[i]) begin
            top_clusters[i] = make_cluster(1'b1, x, energy, nhits);
            bottom_clusters[i] = make_cluster(1'b0, random_x(), $urandom_range(E_MAX, 0), 0);
          end
          bottom_clusters[MAX_CLUSTERS-1] = make_cluster(1'b0, x, energy, nhits);
          send_frame(4'b0001, top_clusters, 4'b1111, bottom_clusters);
        end
      end
    end
  endtask

  task automatic test_cut_boundaries();
    cfg_single_t params[NUM_SINGLES];

    // Random cut values, PDE off
    for (int round = 0; round < 3; round++) begin
      foreach (params[i]) begin
        params[i] = random_params();
        params[i].enable = 1'b1;
        params[i].pde_enable = 1'b0;
        params[i].l1_enable = 1'b0;
        params[i].l2_enable = 1'b0;
        params[i].l1l2_enable = 1'b0;
        params[i].l1l2x_enable = 1'b0;
        params[i].xmin_enable = (i % 2) == 0;
        params[i].nmin = NHIT_W'($urandom_range(15, 0));
        params[i].xmin = COL_W'(random_x());
      end
      commit_now(params);
      boundary_frames(params);
      random_frames(50);
    end

    // Extreme cut values
    foreach (params[i]) begin
      params[i] = reset_single();
      params[i].enable = 1'b1;
      params[i].xmin_enable = 1'b1;
    end
    params[0].emin = '0;
    params[0].emax = '1;
    params[0].nmin = 4'd0;
    params[0].xmin = -6'sd32;
    params[1].emin = '1;
    params[1].emax = '1;
    params[1].nmin = 4'd15;
    params[1].xmin = 6'sd31;
    params[2].emin = 17'd700;
    params[2].emax = 17'd700;
    params[2].nmin = 4'd1;
    params[2].xmin = 6'sd0;
    params[3].emin = 17'd701;
    params[3].emax = 17'd700;
    params[3].nmin = 4'd9;
    params[3].xmin = 6'sd1;
    commit_now(params);
    boundary_frames(params);
    random_frames(100);
    drain();
    report("cut boundaries");
  endtask

  function automatic logic [COEF_W-1:0] extreme(logic negative);
    return negative ? 32'h8000_0000 : 32'h7FFF_FFFF;
  endfunction

  function automatic logic [COEF_W-1:0] random_coefficient();
    case ($urandom_range(
        4, 0
    ))
      0: return extreme(1'b1);
      1: return extreme(1'b0);
      2: return $urandom();
      3: return COEF_W'($urandom_range(1 << 20, 0) - (1 << 19));
      default: return COEF_W'($urandom_range(1 << 12, 0) - (1 << 11));
    endcase
  endfunction

  // Coefficients with P(x) = 65536 * E + delta at one x
  function automatic logic [3:0][COEF_W-1:0] exact_coefficients(int x, int delta);
    logic [3:0][COEF_W-1:0] coef;
    for (int attempt = 0; attempt < 10000; attempt++) begin
      wide_t partial;
      wide_t low;
      wide_t high;
      wide_t energy;
      wide_t c0;
      coef[0] = '0;
      coef[1] = random_coefficient();
      coef[2] = random_coefficient();
      coef[3] = random_coefficient();
      partial = poly(coef, x);
      low = partial - delta - 64'sh8000_0000;
      high = partial - delta + 64'sh7FFF_FFFF;
      energy = wide_t'($urandom_range(E_MAX, 0));
      if (energy * 65536 < low) energy = (low + 65535) / 65536;
      if (energy * 65536 > high) energy = high / 65536;
      if (energy < 0 || energy > E_MAX || energy * 65536 < low || energy * 65536 > high) continue;
      c0 = energy * 65536 + delta - partial;
      coef[0] = c0[COEF_W-1:0];
      if (poly(coef, x) != energy * 65536 + delta) continue;
      return coef;
    end
    $fatal(1, "no exact coefficients for x %0d", x);
  endfunction

  // Every X at the threshold and one step either side, for each instance in turn
  task automatic pde_points(cfg_single_t params[NUM_SINGLES]);
    cluster_t points[$];
    for (int k = 0; k < NUM_SINGLES; k++) begin
      for (int col = 0; col < COLS; col++) begin
        int x;
        wide_t threshold;
        x = col_to_x_ref(col);
        threshold = pde_threshold(params[k].pde, x);
        for (int offset = -1; offset <= 1; offset++) begin
          int energy;
          if (threshold < 0) energy = (offset < 0) ? 0 : offset;
          else if (threshold > E_MAX) energy = E_MAX - 1 + offset;
          else energy = int'(threshold) + offset;
          if (energy < 0 || energy > E_MAX) continue;
          points.push_back(make_cluster(1'b0, x, energy, $urandom_range(9, 1)));
        end
      end
    end
    while (points.size() > 0) begin
      cluster_list_t top_clusters;
      cluster_list_t bottom_clusters;
      logic [MAX_CLUSTERS-1:0] bottom_valid;
      foreach (top_clusters[i]) begin
        top_clusters[i] = make_cluster(1'b1, random_x(), $urandom_range(E_MAX, 0), 0);
        bottom_clusters[i] = make_cluster(1'b0, random_x(), $urandom_range(E_MAX, 0), 0);
      end
      top_clusters[0] = points.pop_front();
      bottom_valid = 4'b0000;
      if (points.size() > 0) begin
        bottom_clusters[MAX_CLUSTERS-1] = points.pop_front();
        bottom_valid = 4'b1111;
      end
      send_frame(4'b0001, top_clusters, bottom_valid, bottom_clusters);
    end
  endtask

  task automatic test_pde_tables();
    logic [3:0][COEF_W-1:0] sets[$];
    int targets[6] = '{-HALF_COLS, -1, 1, 2, HALF_COLS, 17};

    // Each coefficient at both extremes
    for (int signs = 0; signs < 16; signs++) begin
      logic [3:0][COEF_W-1:0] coef;
      for (int n = 0; n < 4; n++) begin
        coef[n] = extreme(signs[n]);
      end
      sets.push_back(coef);
    end

    // P(x) / 65536 an integer and one unit of 2^-16 either side
    foreach (targets[t]) begin
      for (int delta = -1; delta <= 1; delta++) begin
        sets.push_back(exact_coefficients(targets[t], delta));
      end
    end

    while (sets.size() > 0) begin
      cfg_single_t params[NUM_SINGLES];
      foreach (params[i]) begin
        params[i] = reset_single();
        params[i].enable = 1'b1;
        params[i].pde_enable = (i % 2) == 0;
        params[i].nmin = 4'd1;
        params[i].pde = (sets.size() > 0) ? sets.pop_front() : random_params().pde;
      end
      commit_now(params);
      pde_points(params);
      report("pde table");
    end
    drain();
    report("pde tables");
  endtask

  // Random enables and multi-cluster frames
  task automatic test_random_traffic();
    for (int round = 0; round < 8; round++) begin
      cfg_single_t params[NUM_SINGLES];
      foreach (params[i]) begin
        params[i] = random_params();
      end
      request_commit(params);
      random_frames(250);
    end
    drain();
    report("random traffic");
  endtask

  // Frame C uses the whole new table and frame C-1 the old one
  task automatic test_commit_switch();
    int instance_id;
    cfg_single_t start_params[NUM_SINGLES];
    foreach (start_params[i]) begin
      start_params[i] = reset_single();
      start_params[i].enable = 1'b1;
      start_params[i].pde_enable = 1'b1;
      start_params[i].pde = random_params().pde;
    end
    commit_now(start_params);
    for (int round = 0; round < 24 && covered_at_commit != '1; round++) begin
      cfg_single_t params[NUM_SINGLES];
      cfg_single_t old_params;
      int below[$];
      int above[$];
      int slot_x[2][MAX_CLUSTERS];
      int slot_e[2][MAX_CLUSTERS];
      int used;
      instance_id = round % NUM_SINGLES;
      finish_commit();
      old_params = model.active[instance_id];
      foreach (params[i]) begin
        params[i] = model.active[i];
      end
      params[instance_id] = reset_single();
      params[instance_id].enable = 1'b1;
      params[instance_id].pde_enable = 1'b1;
      params[instance_id].pde[0] =
          COEF_W'(int'(old_params.pde[0]) + $urandom_range(1 << 21, 0) - (1 << 20));
      if (!old_params.pde_enable || $signed(
              old_params.pde[0]
          ) < 0 || $signed(
              old_params.pde[0]
          ) > (1 << 28)) begin
        params[instance_id].pde[0] = COEF_W'($urandom_range(1 << 27, 1 << 24));
      end
      params[instance_id].pde[1] = COEF_W'($urandom_range(1 << 17, 0) - (1 << 16));
      params[instance_id].pde[2] = COEF_W'($urandom_range(1 << 13, 0) - (1 << 12));
      params[instance_id].pde[3] = COEF_W'($urandom_range(1 << 10, 0) - (1 << 9));

      // Split X by the direction of the change, uncovered X first
      for (int pass = 0; pass < 2; pass++) begin
        for (int col = 0; col < COLS; col++) begin
          int x;
          wide_t old_threshold;
          wide_t new_threshold;
          if (covered_at_commit[col] != (pass == 1)) continue;
          x = col_to_x_ref(col);
          new_threshold = pde_threshold(params[instance_id].pde, x);
          old_threshold = old_params.pde_enable ? pde_threshold(old_params.pde, x) : 0;
          if (new_threshold < 1 || new_threshold > E_MAX) continue;
          if (old_threshold < new_threshold) below.push_back(col);
          else if (old_threshold > new_threshold) above.push_back(col);
        end
      end
      if (above.size() < 2 || below.size() < 2 * (MAX_CLUSTERS - 1)) begin
        commit_now(params);
        continue;
      end

      // Slots 0 to 2 fail only under the new table, slot 3 passes only under it
      used = 0;
      for (int half = 0; half < 2; half++) begin
        for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
          int col;
          col = (slot < MAX_CLUSTERS - 1) ? below.pop_front() : above.pop_front();
          slot_x[half][slot] = col_to_x_ref(col);
          slot_e[half][slot] = int'(pde_threshold(params[instance_id].pde, slot_x[half][slot])) -
              ((slot < MAX_CLUSTERS - 1) ? 1 : 0);
          covered_at_commit[col] = 1'b1;
          used++;
        end
      end

      request_commit(params);
      while (frame != frame_t'(commit_target - 2)) begin
        random_frame();
      end
      repeat (4) begin
        cluster_list_t top_clusters;
        cluster_list_t bottom_clusters;
        foreach (top_clusters[slot]) begin
          top_clusters[slot] = make_cluster(1'b1, slot_x[1][slot], slot_e[1][slot], 3);
          bottom_clusters[slot] = make_cluster(1'b0, slot_x[0][slot], slot_e[0][slot], 3);
        end
        send_frame(4'b1111, top_clusters, 4'b1111, bottom_clusters);
      end
      finish_commit();
    end
    drain();
    check(covered_at_commit == '1, $sformatf(
          "commit switch covered %0d of %0d columns", $countones(covered_at_commit), COLS));
    report("commit switch");
  endtask

  // Reset in mid-traffic, then a half-frame in the first cycle after it
  task automatic test_reset();
    cfg_single_t params[NUM_SINGLES];
    cluster_list_t top_clusters;
    cluster_list_t bottom_clusters;
    foreach (params[i]) begin
      params[i] = reset_single();
      params[i].enable = 1'b1;
    end
    commit_now(params);
    random_frames(20);
    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    model.reset();
    commit_pending   = 1'b0;
    commit_requested = 1'b0;
    repeat (3) random_frame();
    release_reset = 1'b1;
    foreach (top_clusters[i]) begin
      top_clusters[i] = make_cluster(1'b1, random_x(), 500, 3);
      bottom_clusters[i] = make_cluster(1'b0, random_x(), 500, 3);
    end
    send_frame(4'b1111, top_clusters, 4'b1111, bottom_clusters);
    random_frames(20);
    commit_now(params);
    foreach (top_clusters[i]) begin
      top_clusters[i] = make_cluster(1'b1, random_x(), 500, 3);
      bottom_clusters[i] = make_cluster(1'b0, random_x(), 500, 3);
    end
    send_frame(4'b1111, top_clusters, 4'b1111, bottom_clusters);
    random_frames(20);
    drain();
    report("reset");
  endtask

  initial begin
    int unsigned seed;
    // The simulator seed applies unless +seed=N is given
    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new();
    $display("tb_tct_single: %0d instances", NUM_SINGLES);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_cut_boundaries();
    test_pde_tables();
    test_random_traffic();
    test_commit_switch();
    test_reset();

    $display("latency %0d to %0d cycles", latency_min, latency_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_tct_single: %0d checks failed", failed);
    end
    $finish;
  end

  initial begin
    #5_000_000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tct_single: timed out");
  end

endmodule

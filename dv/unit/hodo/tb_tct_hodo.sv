// Hodoscope, multiplicity and calibration unit test

module tb_tct_hodo;
  import tct_pkg::*;
  import tct_hodo_ref_pkg::*;

  // Cycles from a release to the cluster stream of the frame four earlier. An output N cycles
  // after an input is registered at the edge N-1 after the one that takes the input.
  localparam int CLUSTER_DELAY = 9;
  localparam int COMMIT_LEAD = 12;
  localparam int COMMIT_HOLD = 32;
  localparam int MAX_REPORTS = 40;
  localparam int START_FRAME = 65500;
  localparam int MATCH_ADDR = int'(TBL_HODO_MATCH_BASE);
  localparam int RANGE_ADDR = int'(TBL_HODO_RANGE_BASE);
  // Spacing of the X ranges in the table test, so that every range fits inside the array
  localparam int RANGE_STEP = ((COLS / 2 - 5) / TILES > 0) ? (COLS / 2 - 5) / TILES : 1;
  localparam int E_LIMIT = (1 << E_W) - 1;
  localparam int SUM_LIMIT = (1 << SUM_W) - 1;

  typedef struct {
    bit           released;
    int           tiles[NUM_TILES];
    int           aux[NUM_AUX];
    bit           err;
    ref_cluster_t top[MAX_CLUSTERS];
    ref_cluster_t bottom[MAX_CLUSTERS];
  } stim_t;

  typedef struct {
    int frame;
    int tiles[NUM_TILES];
    int aux[NUM_AUX];
    bit err;
  } rel_item_t;

  typedef struct {
    int                          frame;
    bit                          top;
    logic [MAX_CLUSTERS-1:0]     valid;
    cluster_t [MAX_CLUSTERS-1:0] clusters;
  } half_item_t;

  typedef struct {
    half_item_t in;
    half_out_t  out;
  } hodo_exp_t;

  typedef struct {
    int         frame;
    frame_out_t out;
  } calib_exp_t;

  typedef struct {
    bit write;
    int addr;
    int data;
  } tbl_op_t;

  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b0;
  logic                                      rel_valid = 1'b0;
  frame_t                                    rel_frame = '0;
  energy_t     [   NUM_TILES-1:0]            rel_tile = '0;
  logic        [     NUM_AUX-1:0][RAW_W-1:0] rel_aux = '0;
  logic                                      rel_err = 1'b0;
  logic                                      in_valid = 1'b0;
  frame_t                                    in_frame = '0;
  logic                                      in_top = 1'b0;
  logic        [MAX_CLUSTERS-1:0]            in_cluster_valid = '0;
  cluster_t    [MAX_CLUSTERS-1:0]            in_cluster = '0;
  cfg_t                                      cfg = '0;
  logic                                      commit_pending = 1'b0;
  frame_t                                    commit_frame = '0;
  logic                                      tbl_we = 1'b0;
  logic        [ TBL_INDEX_W-1:0]            tbl_addr = '0;
  logic        [  APB_DATA_W-1:0]            tbl_wdata = '0;
  logic        [ TBL_INDEX_W-1:0]            tbl_raddr = '0;
  logic        [  APB_DATA_W-1:0]            tbl_rdata;

  logic                                      hodo_valid;
  frame_t                                    hodo_frame;
  logic                                      hodo_top;
  logic        [MAX_CLUSTERS-1:0]            hodo_cluster_valid;
  cluster_t    [MAX_CLUSTERS-1:0]            hodo_cluster;
  hodo_flags_t [MAX_CLUSTERS-1:0]            hodo_flags;
  logic        [ HODO_LAYERS-1:0]            hodo_layer;

  logic                                      mc_valid;
  frame_t                                    mc_frame;
  logic                                      mc_mult_fire;
  record_t                                   mc_mult_rec;
  calib_fire_t                               mc_calib_fire;
  record_t                                   mc_calib_rec;

  hodo_ref                                   model;
  rel_item_t                                 rel_plan              [longint];
  half_item_t                                half_plan             [longint];
  hodo_exp_t                                 hodo_exp              [longint];
  calib_exp_t                                calib_exp             [longint];
  tbl_op_t                                   tbl_ops               [            $];
  stim_t                                     stim_store            [int];
  int                                        match_shadow          [MATCH_ENTRIES];
  int                                        range_shadow          [RANGE_ENTRIES];

  longint                                    edges = 0;
  logic                                      reset_edge = 1'b1;
  logic        [  APB_DATA_W-1:0]            tbl_expect;
  int                                        passed = 0;
  int                                        failed = 0;
  int                                        frame = START_FRAME;
  int                                        commit_target = 0;
  bit                                        shadow_noise = 1'b1;
  int                                        outputs_seen = 0;
  int                                        flags_seen            [            4];
  int                                        fires_seen            [            5];

  always #1 clk = ~clk;

  tct_hodo u_hodo (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_rel_tile      (rel_tile),
      .i_valid         (in_valid),
      .i_frame         (in_frame),
      .i_top           (in_top),
      .i_cluster_valid (in_cluster_valid),
      .i_cluster       (in_cluster),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .i_tbl_raddr     (tbl_raddr),
      .o_tbl_rdata     (tbl_rdata),
      .o_valid         (hodo_valid),
      .o_frame         (hodo_frame),
      .o_top           (hodo_top),
      .o_cluster_valid (hodo_cluster_valid),
      .o_cluster       (hodo_cluster),
      .o_flags         (hodo_flags),
      .o_layer         (hodo_layer)
  );

  tct_mult_calib u_mult_calib (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rel_valid     (rel_valid),
      .i_rel_frame     (rel_frame),
      .i_rel_aux       (rel_aux),
      .i_rel_err       (rel_err),
      .i_valid         (hodo_valid),
      .i_frame         (hodo_frame),
      .i_top           (hodo_top),
      .i_cluster_valid (hodo_cluster_valid),
      .i_cluster       (hodo_cluster),
      .i_layer         (hodo_layer),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .o_valid         (mc_valid),
      .o_frame         (mc_frame),
      .o_mult_fire     (mc_mult_fire),
      .o_mult_rec      (mc_mult_rec),
      .o_calib_fire    (mc_calib_fire),
      .o_calib_rec     (mc_calib_rec)
  );

  // Count one check
  function automatic void check(logic ok, string what);
    if (ok === 1'b1) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("FAIL edge %0d: %s", edges, what);
      end
    end
  endfunction

  // Table word as it reads back
  function automatic int table_read(int addr);
    if (addr >= MATCH_ADDR && addr < MATCH_ADDR + MATCH_ENTRIES) begin
      return match_shadow[addr-MATCH_ADDR] & ((1 << TILES) - 1);
    end
    if (addr >= RANGE_ADDR && addr < RANGE_ADDR + RANGE_ENTRIES) begin
      return range_shadow[addr-RANGE_ADDR] & 'h3F3F;
    end
    return 0;
  endfunction

  // Count the edges and note whether reset was sampled
  always @(posedge clk) begin
    edges++;
    reset_edge = !rst_n;
  end

  // Check the outputs after each edge, then drive the inputs of the next one
  always @(negedge clk) begin
    longint next;

    if (reset_edge) begin
      check(!hodo_valid && !mc_valid, "output valid in reset");
      check(tbl_rdata == '0, "table read data in reset");
    end else begin
      if (hodo_exp.exists(edges)) begin
        hodo_exp_t item;
        item = hodo_exp[edges];
        hodo_exp.delete(edges);
        check(hodo_valid && hodo_frame == frame_t'(item.in.frame) && hodo_top == item.in.top,
              $sformatf("hodo output frame %0d top %0d missing", item.in.frame, item.in.top));
        check(hodo_cluster_valid == item.in.valid && hodo_cluster == item.in.clusters, $sformatf(
              "hodo frame %0d top %0d: clusters changed", item.in.frame, item.in.top));
        check(hodo_layer == item.out.layer, $sformatf(
              "hodo frame %0d top %0d: layers %b, expected %b",
              item.in.frame,
              item.in.top,
              hodo_layer,
              item.out.layer
              ));
        for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
          logic [3:0] got;
          got = {
            hodo_flags[slot].l1l2x, hodo_flags[slot].l1l2, hodo_flags[slot].l2, hodo_flags[slot].l1
          };
          check(got == item.out.flags[slot], $sformatf(
                "hodo frame %0d top %0d slot %0d: flags %b, expected %b",
                item.in.frame,
                item.in.top,
                slot,
                got,
                item.out.flags[slot]
                ));
          for (int f = 0; f < 4; f++) begin
            if (got[f]) flags_seen[f]++;
          end
        end
      end else begin
        check(!hodo_valid, $sformatf("unexpected hodo output frame %0d", hodo_frame));
      end

      if (calib_exp.exists(edges)) begin
        calib_exp_t item;
        logic [3:0] got;
        item = calib_exp[edges];
        calib_exp.delete(edges);
        got = {mc_calib_fire.pulser, mc_calib_fire.hodo, mc_calib_fire.cosmic, mc_calib_fire.led};
        outputs_seen++;
        check(mc_valid && mc_frame == frame_t'(item.frame), $sformatf(
              "mult_calib output frame %0d missing", item.frame));
        check(mc_mult_fire == item.out.mult_fire && mc_mult_rec == item.out.mult_rec, $sformatf(
              "frame %0d: multiplicity %0d %016h, expected %0d %016h (sums %0d %0d)",
              item.frame,
              mc_mult_fire,
              mc_mult_rec,
              item.out.mult_fire,
              item.out.mult_rec,
              item.out.top_sum,
              item.out.bottom_sum
              ));
        check(got == item.out.fire && mc_calib_rec == item.out.calib_rec, $sformatf(
              "frame %0d: calibration %b %016h, expected %b %016h",
              item.frame,
              got,
              mc_calib_rec,
              item.out.fire,
              item.out.calib_rec
              ));
        for (int f = 0; f < 4; f++) begin
          if (got[f]) fires_seen[f]++;
        end
        if (mc_mult_fire) fires_seen[4]++;
      end else begin
        check(!mc_valid, $sformatf("unexpected mult_calib output frame %0d", mc_frame));
      end

      check(tbl_rdata == tbl_expect, $sformatf(
            "table read %08h, expected %08h", tbl_rdata, tbl_expect));
    end

    // Drive the edge after this one
    next = edges + 1;
    if (rel_plan.exists(next)) begin
      rel_item_t item;
      item = rel_plan[next];
      rel_plan.delete(next);
      rel_valid = 1'b1;
      rel_frame = frame_t'(item.frame);
      for (int i = 0; i < NUM_TILES; i++) rel_tile[i] = energy_t'(item.tiles[i]);
      for (int i = 0; i < NUM_AUX; i++) rel_aux[i] = RAW_W'(item.aux[i]);
      rel_err = item.err;
    end else begin
      rel_valid = 1'b0;
      rel_frame = frame_t'($urandom());
      for (int i = 0; i < NUM_TILES; i++) rel_tile[i] = energy_t'($urandom());
      for (int i = 0; i < NUM_AUX; i++) rel_aux[i] = RAW_W'($urandom());
      rel_err = 1'($urandom());
    end

    if (half_plan.exists(next)) begin
      half_item_t item;
      item = half_plan[next];
      half_plan.delete(next);
      in_valid = 1'b1;
      in_frame = frame_t'(item.frame);
      in_top = item.top;
      in_cluster_valid = item.valid;
      in_cluster = item.clusters;
    end else begin
      in_valid = 1'b0;
      in_frame = frame_t'($urandom());
      in_top = 1'($urandom());
      in_cluster_valid = MAX_CLUSTERS'($urandom());
    end

    // One table access per edge, and a read of a random address otherwise
    tbl_we = 1'b0;
    tbl_addr = TBL_INDEX_W'($urandom());
    tbl_wdata = $urandom();
    tbl_raddr = TBL_INDEX_W'(($urandom_range(1, 0) == 0) ? $urandom_range(
                             RANGE_ADDR + RANGE_ENTRIES + 1, MATCH_ADDR - 1) : $urandom());
    if (rst_n && tbl_ops.size() > 0) begin
      tbl_op_t op;
      op = tbl_ops.pop_front();
      if (op.write) begin
        tbl_we = 1'b1;
        tbl_addr = TBL_INDEX_W'(op.addr);
        tbl_wdata = op.data;
      end else begin
        tbl_raddr = TBL_INDEX_W'(op.addr);
      end
    end
    tbl_expect = rst_n ? table_read(int'(tbl_raddr)) : '0;
    if (rst_n && tbl_we) begin
      if (int'(tbl_addr) >= MATCH_ADDR && int'(tbl_addr) < MATCH_ADDR + MATCH_ENTRIES) begin
        match_shadow[int'(tbl_addr)-MATCH_ADDR] = int'(tbl_wdata);
      end
      if (int'(tbl_addr) >= RANGE_ADDR && int'(tbl_addr) < RANGE_ADDR + RANGE_ENTRIES) begin
        range_shadow[int'(tbl_addr)-RANGE_ADDR] = int'(tbl_wdata);
      end
    end
  end

  // Step to the next edge, half a cycle after it
  task automatic tick();
    @(posedge clk);
    #0.5;
  endtask

  function automatic cluster_t to_cluster(ref_cluster_t c, int frame, bit top);
    cluster_t out;
    out = '0;
    out.frame = frame_t'(frame);
    out.top = top;
    out.col = COL_W'($urandom_range(COLS - 1, 0));
    if (c.valid) begin
      out.col = COL_W'(c.col);
    end
    out.row = top ? ROW_W'($urandom_range(ROWS - 1, HALF_ROWS)) :
        ROW_W'($urandom_range(HALF_ROWS - 1, 0));
    out.energy = sum_t'(c.valid ? c.energy : $urandom());
    out.nhits = NHIT_W'(c.valid ? c.nhits : $urandom());
    out.colsum = {$urandom(), $urandom()};
    out.rowsum = {$urandom(), $urandom()};
    out.align_err = 1'($urandom());
    out.overflow = 1'($urandom());
    return out;
  endfunction

  // Clusters fill their slots from slot 0
  function automatic half_item_t to_half(ref_cluster_t list[MAX_CLUSTERS], int frame, bit top);
    half_item_t item;
    item.frame = frame;
    item.top   = top;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      item.valid[slot] = list[slot].valid;
      item.clusters[slot] = to_cluster(list[slot], frame, top);
    end
    return item;
  endfunction

  // Release one frame period, or leave it unreleased
  task automatic frame_step(stim_t s);
    longint edge_at;
    edge_at = edges + 1;
    if (commit_pending && frame >= commit_target + COMMIT_HOLD && s.released) begin
      commit_pending = 1'b0;
    end
    if (shadow_noise && !commit_pending) begin
      logic [$bits(cfg_t)+31:0] noise;
      for (int i = 0; i < $bits(cfg_t); i += 32) noise[i+:32] = $urandom();
      cfg = cfg_t'(noise[$bits(cfg_t)-1:0]);
    end
    stim_store[frame] = s;
    if (s.released) begin
      rel_item_t item;
      item.frame = frame;
      item.tiles = s.tiles;
      item.aux = s.aux;
      item.err = s.err;
      rel_plan[edge_at] = item;
      model.release_frame(frame, s.tiles, s.aux, s.err);
      if (model.released.exists(frame - 4)) begin
        stim_t old;
        hodo_exp_t top_item;
        hodo_exp_t bottom_item;
        calib_exp_t calib_item;
        frame_out_t out;
        longint top_edge;
        old = stim_store[frame-4];
        out = model.evaluate(frame - 4, old.top, old.bottom);
        top_edge = edge_at + CLUSTER_DELAY;
        top_item.in = to_half(old.top, frame - 4, 1'b1);
        top_item.out = out.half[1];
        bottom_item.in = to_half(old.bottom, frame - 4, 1'b0);
        bottom_item.out = out.half[0];
        half_plan[top_edge] = top_item.in;
        half_plan[top_edge+1] = bottom_item.in;
        hodo_exp[top_edge+HODO_LATENCY-1] = top_item;
        hodo_exp[top_edge+HODO_LATENCY] = bottom_item;
        calib_item.frame = frame - 4;
        calib_item.out = out;
        calib_exp[top_edge+HODO_LATENCY+MULT_CALIB_LATENCY] = calib_item;
      end
    end
    stim_store.delete(frame - 8);
    frame++;
    tick();
    tick();
  endtask

  // Reset in the middle of traffic
  task automatic do_reset(int cycles);
    longint first;
    rst_n = 1'b0;
    first = edges + 1;
    foreach (half_plan[e]) if (e >= first) half_plan.delete(e);
    foreach (hodo_exp[e]) if (e >= first) hodo_exp.delete(e);
    foreach (calib_exp[e]) if (e >= first) calib_exp.delete(e);
    tbl_ops.delete();
    model.clear();
    stim_store.delete();
    commit_pending = 1'b0;
    foreach (match_shadow[e]) match_shadow[e] = 0;
    foreach (range_shadow[e]) range_shadow[e] = 0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  task automatic wait_tables();
    while (tbl_ops.size() > 0) tick();
  endtask

  task automatic table_write(int addr, int data);
    tbl_op_t op;
    op.write = 1'b1;
    op.addr  = addr;
    op.data  = data;
    tbl_ops.push_back(op);
  endtask

  task automatic table_read_back(int addr);
    tbl_op_t op;
    op.write = 1'b0;
    op.addr  = addr;
    op.data  = 0;
    tbl_ops.push_back(op);
  endtask

  function automatic ref_cluster_t no_cluster();
    ref_cluster_t c;
    c.valid = 1'b0;
    c.energy = 0;
    c.nhits = 0;
    c.col = 0;
    return c;
  endfunction

  function automatic int x_to_col(int x);
    return (x < 0) ? x + COLS / 2 : x + COLS / 2 - 1;
  endfunction

  function automatic ref_cluster_t cluster_at(int x, int energy, int nhits);
    ref_cluster_t c;
    c.valid = 1'b1;
    c.energy = energy;
    c.nhits = nhits;
    c.col = x_to_col(x);
    return c;
  endfunction

  // A released frame without tiles or aux pulses, with one cluster per half
  function automatic stim_t quiet();
    stim_t s;
    s.released = 1'b1;
    foreach (s.tiles[i]) s.tiles[i] = 0;
    foreach (s.aux[i]) s.aux[i] = 0;
    s.err = 1'b0;
    foreach (s.top[i]) begin
      s.top[i] = no_cluster();
      s.bottom[i] = no_cluster();
    end
    s.top[0] = cluster_at(3, 500, 3);
    s.bottom[0] = cluster_at(-3, 500, 3);
    return s;
  endfunction

  task automatic quiet_frames(int count);
    repeat (count) frame_step(quiet());
  endtask

  // Commit a configuration and run until it is no longer pending
  task automatic commit(cfg_t next_cfg);
    commit_after(next_cfg, COMMIT_LEAD);
  endtask

  task automatic commit_after(cfg_t next_cfg, int lead);
    frame_cfg_t expected;
    wait_tables();
    while (commit_pending) frame_step(quiet());
    cfg = next_cfg;
    commit_target = frame + lead;
    expected = from_fields(cfg, match_shadow, range_shadow);
    model.commit(commit_target, expected);
    commit_pending = 1'b1;
    commit_frame   = frame_t'(commit_target);
  endtask

  task automatic finish_commit();
    while (commit_pending) frame_step(quiet());
  endtask

  function automatic cfg_t base_cfg();
    cfg_t c;
    c = '0;
    c.mult.emax = '1;
    c.hodo.hit_threshold = E_W'(1);
    c.hodo.tile_threshold = TILE_SUM_W'(1);
    return c;
  endfunction

  // Spec checks of the model on hand-derived values
  function automatic frame_out_t result_of(int at);
    frame_out_t none;
    if (model.result.exists(at)) return model.result[at];
    check(1'b0, $sformatf("frame %0d was not evaluated", at));
    none = '{default: '0};
    return none;
  endfunction

  function automatic void expect_layer(int at, int half, bit [1:0] layer, string what);
    frame_out_t out;
    out = result_of(at);
    check(
        out.half[half].layer == layer, $sformatf(
        "%s: frame %0d half %0d layers %b, expected %b", what, at, half, out.half[half].layer, layer
        ));
  endfunction

  function automatic void expect_fire(int at, int source, bit value, string what);
    frame_out_t out;
    out = result_of(at);
    if (source == 4) begin
      check(out.mult_fire == value, $sformatf(
            "%s: frame %0d multiplicity %0d", what, at, out.mult_fire));
    end else begin
      check(out.fire[source] == value, $sformatf(
            "%s: frame %0d source bit %0d is %0d", what, at, source, out.fire[source]));
    end
  endfunction

  function automatic void expect_flag(int at, int half, int slot, int flag, bit value, string what);
    frame_out_t out;
    out = result_of(at);
    check(out.half[half].flags[slot][flag] == value, $sformatf(
          "%s: frame %0d half %0d slot %0d flag %0d is %0d",
          what,
          at,
          half,
          slot,
          flag,
          out.half[half].flags[slot][flag]
          ));
  endfunction

  function automatic void report(string section);
    $display("%s: %0d passed, %0d failed so far, frame %0d", section, passed, failed, frame);
  endfunction

  // Tiles as a list of (index, value) pairs, with clusters that fail every multiplicity cut
  function automatic stim_t bare();
    stim_t s;
    s = quiet();
    s.top[0].energy = 50;
    s.bottom[0].energy = 50;
    return s;
  endfunction

  function automatic int tile_index(int half, int layer, int tile);
    return (2 * half + layer) * TILES + tile;
  endfunction

  function automatic int range_word(int xmin, int xmax);
    return ((xmax & 'h3F) << 8) | (xmin & 'h3F);
  endfunction

  // Open match table and full ranges
  task automatic open_tables();
    for (int e = 0; e < MATCH_ENTRIES; e++) table_write(MATCH_ADDR + e, 32'hFFFF_FFFF);
    for (int e = 0; e < RANGE_ENTRIES; e++) table_write(RANGE_ADDR + e, range_word(-32, 31));
  endtask

  task automatic case_hit_rule();
    cfg_t c;
    int first;
    int mid;
    stim_t s;
    mid = TILES / 2;
    c = base_cfg();
    c.hodo.hit_threshold = E_W'(10);
    c.hodo.tile_threshold = TILE_SUM_W'(100);
    open_tables();
    commit(c);
    finish_commit();
    first = frame;

    // Alone at and one below the tile threshold
    s = quiet();
    s.tiles[tile_index(0, 0, mid)] = 100;
    frame_step(s);
    s = quiet();
    s.tiles[tile_index(0, 0, mid)] = 99;
    frame_step(s);

    // Neighbour sums at and one below
    s = quiet();
    s.tiles[tile_index(0, 1, mid)] = 60;
    s.tiles[tile_index(0, 1, mid-1)] = 40;
    frame_step(s);
    s = quiet();
    s.tiles[tile_index(0, 1, mid)] = 60;
    s.tiles[tile_index(0, 1, mid-1)] = 39;
    frame_step(s);

    // First and last tile of a layer with their only neighbour
    s = quiet();
    s.tiles[tile_index(1, 0, 0)] = 50;
    s.tiles[tile_index(1, 0, 1)] = 50;
    frame_step(s);
    s = quiet();
    s.tiles[tile_index(1, 0, 0)] = 50;
    s.tiles[tile_index(1, 0, 1)] = 49;
    frame_step(s);
    s = quiet();
    s.tiles[tile_index(1, 1, TILES-1)] = 90;
    s.tiles[tile_index(1, 1, TILES-2)] = 10;
    frame_step(s);
    s = quiet();
    s.tiles[tile_index(1, 1, TILES-1)] = 95;
    s.tiles[tile_index(1, 1, TILES-2)] = 9;
    frame_step(s);

    // Tiles across a layer or half boundary are not neighbours
    s = quiet();
    s.tiles[tile_index(0, 0, TILES-1)] = 50;
    s.tiles[tile_index(0, 1, 0)] = 50;
    frame_step(s);
    s = quiet();
    s.tiles[tile_index(0, 1, TILES-1)] = 50;
    s.tiles[tile_index(1, 0, 0)] = 50;
    frame_step(s);

    // Layer ends alone, and a tile exactly at the hit threshold
    s = quiet();
    s.tiles[tile_index(0, 0, 0)] = 100;
    s.tiles[tile_index(1, 1, TILES-1)] = 100;
    frame_step(s);
    s = quiet();
    s.tiles[tile_index(1, 0, mid)] = 10;
    s.tiles[tile_index(1, 0, mid+1)] = 90;
    frame_step(s);
    s = quiet();
    s.tiles[tile_index(1, 0, mid)] = 9;
    s.tiles[tile_index(1, 0, mid+1)] = 90;
    frame_step(s);
    quiet_frames(5);

    expect_layer(first, 0, 2'b01, "tile at the threshold");
    expect_layer(first + 1, 0, 2'b00, "tile one below");
    expect_layer(first + 2, 0, 2'b10, "neighbour sum at the threshold");
    expect_layer(first + 3, 0, 2'b00, "neighbour sum one below");
    expect_layer(first + 4, 1, 2'b01, "first tile with its neighbour");
    expect_layer(first + 5, 1, 2'b00, "first tile one below");
    expect_layer(first + 6, 1, 2'b10, "last tile with a neighbour at the hit threshold");
    expect_layer(first + 7, 1, 2'b00, "neighbour below the hit threshold");
    expect_layer(first + 8, 0, 2'b00, "layer boundary");
    expect_layer(first + 9, 0, 2'b00, "half boundary, bottom");
    expect_layer(first + 9, 1, 2'b00, "half boundary, top");
    expect_layer(first + 10, 0, 2'b01, "first tile alone");
    expect_layer(first + 10, 1, 2'b10, "last tile alone");
    expect_layer(first + 11, 1, 2'b01, "tile at the hit threshold");
    expect_layer(first + 12, 1, 2'b00, "neighbour below the hit threshold adds nothing");
    report("hit rule");
  endtask

  task automatic case_persistence();
    cfg_t c;
    int first;
    stim_t s;
    c = base_cfg();
    commit(c);
    finish_commit();

    // One frame
    first = frame;
    s = quiet();
    s.tiles[tile_index(0, 0, 2)] = 200;
    frame_step(s);
    quiet_frames(6);
    expect_layer(first, 0, 2'b01, "persistence 1, own frame");
    expect_layer(first + 1, 0, 2'b00, "persistence 1, next frame");

    // Eight frames, a single hit and one renewed three frames later
    c.hodo.persist = 3'd7;
    commit(c);
    finish_commit();
    first = frame;
    s = quiet();
    s.tiles[tile_index(1, 1, 3)] = 200;
    frame_step(s);
    quiet_frames(12);
    expect_layer(first + 7, 1, 2'b10, "persistence 8, last frame");
    expect_layer(first + 8, 1, 2'b00, "persistence 8, first frame after");
    first = frame;
    s = quiet();
    s.tiles[tile_index(0, 0, 3)] = 200;
    frame_step(s);
    quiet_frames(2);
    s = quiet();
    s.tiles[tile_index(0, 0, 4)] = 200;
    frame_step(s);
    quiet_frames(12);
    expect_layer(first + 10, 0, 2'b01, "renewed hit, last frame");
    expect_layer(first + 11, 0, 2'b00, "renewed hit, first frame after");

    // Unreleased frames inside the window do not stretch it
    first = frame;
    s = quiet();
    s.tiles[tile_index(1, 0, 0)] = 200;
    frame_step(s);
    s = quiet();
    s.released = 1'b0;
    frame_step(s);
    frame_step(s);
    frame_step(s);
    quiet_frames(12);
    expect_layer(first + 7, 1, 2'b01, "persistence over unreleased frames, last frame");
    expect_layer(first + 8, 1, 2'b00, "persistence over unreleased frames, first frame after");
    report("persistence");
  endtask

  task automatic case_tables();
    cfg_t c;
    stim_t s;
    int lo[HALVES][TILES];
    int hi[HALVES][TILES];
    int partner[HALVES][TILES];
    int first;
    c = base_cfg();

    // One match per layer-1 tile, and X ranges that overlap by three columns
    for (int h = 0; h < HALVES; h++) begin
      for (int a = 0; a < TILES; a++) begin
        partner[h][a] = (a + 1 + h) % TILES;
        lo[h][a] = (h == 0) ? 2 + RANGE_STEP * a : -(5 + RANGE_STEP * a);
        hi[h][a] = lo[h][a] + 3;
        table_write(MATCH_ADDR + h * TILES + a, 32'hFFFF_0000 | (1 << partner[h][a]));
        table_write(RANGE_ADDR + tile_index(h, 0, a), 32'h00C0_C000 | range_word(lo[h][a], hi[h][a]
                    ));
        table_write(RANGE_ADDR + tile_index(h, 1, partner[h][a]), range_word(
                    lo[h][a] + 1, hi[h][a] + 1));
      end
    end
    for (int e = 0; e < MATCH_ENTRIES; e++) table_read_back(MATCH_ADDR + e);
    for (int e = 0; e < RANGE_ENTRIES; e++) table_read_back(RANGE_ADDR + e);
    table_read_back(MATCH_ADDR + MATCH_ENTRIES);
    table_read_back(RANGE_ADDR + RANGE_ENTRIES);
    table_read_back(MATCH_ADDR - 1);
    commit(c);
    finish_commit();

    // Each entry matched and not matched, with clusters at the range edges
    first = frame;
    for (int h = 0; h < HALVES; h++) begin
      for (int a = 0; a < TILES; a++) begin
        for (int variant = 0; variant < 2; variant++) begin
          s = quiet();
          s.tiles[tile_index(h, 0, a)] = 100;
          s.tiles[tile_index(h, 1, (partner[h][a]+variant)%TILES)] = 100;
          if (h == 1) begin
            s.top[0] = cluster_at(lo[h][a] + 1, 500, 3);
            s.top[1] = cluster_at(lo[h][a], 500, 3);
            s.top[2] = cluster_at(hi[h][a], 500, 3);
            s.top[3] = cluster_at(hi[h][a] + 1, 500, 3);
          end else begin
            s.bottom[0] = cluster_at(lo[h][a] + 1, 500, 3);
            s.bottom[1] = cluster_at(lo[h][a], 500, 3);
            s.bottom[2] = cluster_at(hi[h][a], 500, 3);
            s.bottom[3] = cluster_at(hi[h][a] + 1, 500, 3);
          end
          frame_step(s);
        end
      end
    end
    quiet_frames(5);
    for (int h = 0; h < HALVES; h++) begin
      for (int a = 0; a < TILES; a++) begin
        int at;
        at = first + 2 * (h * TILES + a);
        expect_flag(at, h, 0, FLAG_L1L2, 1'b1, "matched tiles");
        expect_flag(at, h, 0, FLAG_L1L2X, 1'b1, "X inside both ranges");
        expect_flag(at, h, 1, FLAG_L1L2X, 1'b0, "X inside the layer-1 range only");
        expect_flag(at, h, 2, FLAG_L1L2X, 1'b1, "X at the top of both ranges");
        expect_flag(at, h, 3, FLAG_L1L2X, 1'b0, "X inside the layer-2 range only");
        expect_flag(at + 1, h, 0, FLAG_L1L2, 1'b0, "unmatched tiles");
        expect_flag(at + 1, h, 0, FLAG_L1, 1'b1, "unmatched tiles, layer 1");
        expect_flag(at + 1, h, 0, FLAG_L2, 1'b1, "unmatched tiles, layer 2");
      end
    end
    report("tables");
  endtask

  task automatic case_cosmic();
    cfg_t c;
    stim_t s;
    int at;
    int bottom_at;
    int neither_at;
    c = base_cfg();
    c.calib.cosmic_threshold = RAW_W'(100);
    c.calib.cosmic_window = COSMIC_WINDOW_W'(256);
    c.calib.cosmic_top_enable = 1'b1;
    c.calib.cosmic_bottom_enable = 1'b1;
    c.calib.led_enable = 1'b1;
    c.calib.led_threshold = RAW_W'(50);
    commit(c);
    finish_commit();

    // Top then bottom 256 frames later, with LED at and below its threshold on the way
    at = frame;
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    frame_step(s);
    quiet_frames(9);
    s = quiet();
    s.aux[AUX_LED] = 50;
    frame_step(s);
    s = quiet();
    s.aux[AUX_LED] = 49;
    frame_step(s);
    quiet_frames(244);
    s = quiet();
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    quiet_frames(5);
    expect_fire(at, FIRE_COSMIC, 1'b0, "top alone");
    expect_fire(at + 10, FIRE_LED, 1'b1, "LED at the threshold");
    expect_fire(at + 11, FIRE_LED, 1'b0, "LED one below");
    expect_fire(at + 256, FIRE_COSMIC, 1'b1, "bottom 256 frames after top");

    // 257 frames apart
    quiet_frames(260);
    at = frame;
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    frame_step(s);
    quiet_frames(256);
    s = quiet();
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    quiet_frames(5);
    expect_fire(at + 257, FIRE_COSMIC, 1'b0, "bottom 257 frames after top");

    // Bottom first, then the same frame, then one line below its threshold
    quiet_frames(260);
    at = frame;
    s = quiet();
    s.aux[AUX_COSMIC_BOTTOM] = 200;
    frame_step(s);
    quiet_frames(255);
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 200;
    frame_step(s);
    quiet_frames(260);
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    quiet_frames(260);
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 99;
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    quiet_frames(5);
    expect_fire(at + 256, FIRE_COSMIC, 1'b1, "top 256 frames after bottom");
    expect_fire(at + 517, FIRE_COSMIC, 1'b1, "both in one frame");
    expect_fire(at + 778, FIRE_COSMIC, 1'b0, "top one below the threshold");

    // Each side alone, then neither
    c.calib.cosmic_bottom_enable = 1'b0;
    commit(c);
    finish_commit();
    at = frame;
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    frame_step(s);
    s = quiet();
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    c.calib.cosmic_top_enable = 1'b0;
    c.calib.cosmic_bottom_enable = 1'b1;
    commit(c);
    finish_commit();
    quiet_frames(2);
    bottom_at = frame;
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    frame_step(s);
    s = quiet();
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    c.calib.cosmic_bottom_enable = 1'b0;
    commit(c);
    finish_commit();
    neither_at = frame;
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    quiet_frames(5);
    expect_fire(at, FIRE_COSMIC, 1'b1, "top side alone");
    expect_fire(at + 1, FIRE_COSMIC, 1'b0, "bottom pulse with the top side alone");
    expect_fire(bottom_at, FIRE_COSMIC, 1'b0, "top pulse with the bottom side alone");
    expect_fire(bottom_at + 1, FIRE_COSMIC, 1'b1, "bottom side alone");
    expect_fire(neither_at, FIRE_COSMIC, 1'b0, "neither side enabled");

    // A pulse 65,536 frames old must not meet its own frame number again
    c.calib.cosmic_top_enable = 1'b1;
    c.calib.cosmic_bottom_enable = 1'b1;
    commit(c);
    finish_commit();
    at = frame;
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    frame_step(s);
    quiet_frames(65535);
    s = quiet();
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    quiet_frames(5);
    expect_fire(at + 65536, FIRE_COSMIC, 1'b0, "bottom 65,536 frames after top");
    quiet_frames(300);
    at = frame;
    s = quiet();
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    quiet_frames(65535);
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    frame_step(s);
    quiet_frames(5);
    expect_fire(at + 65536, FIRE_COSMIC, 1'b0, "top 65,536 frames after bottom");

    // Windows above 256 act as 256
    c.calib.cosmic_window = COSMIC_WINDOW_W'(511);
    commit(c);
    finish_commit();
    quiet_frames(300);
    at = frame;
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    frame_step(s);
    quiet_frames(255);
    s = quiet();
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    quiet_frames(300);
    s = quiet();
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    quiet_frames(256);
    s = quiet();
    s.aux[AUX_COSMIC_TOP] = 100;
    frame_step(s);
    quiet_frames(5);
    expect_fire(at + 256, FIRE_COSMIC, 1'b1, "window 511, 256 frames apart");
    expect_fire(at + 814, FIRE_COSMIC, 1'b0, "window 511, 257 frames apart");
    report("cosmic");
  endtask

  task automatic case_multiplicity();
    cfg_t c;
    stim_t s;
    int at;
    c = base_cfg();
    c.mult.enable = 1'b1;
    c.mult.emin = SUM_W'(100);
    c.mult.emax = SUM_W'(1000);
    c.mult.nmin = NHIT_W'(2);
    c.mult.window = MULT_WINDOW_W'(1);
    c.mult.top_min = MULT_HALF_W'(2);
    c.mult.bottom_min = MULT_HALF_W'(1);
    c.mult.total_min = MULT_TOTAL_W'(4);
    c.calib.hodo_top_enable = 1'b1;
    commit(c);
    finish_commit();

    // Window of one frame, each minimum met and one short
    at = frame;
    s = bare();
    s.top[0] = cluster_at(5, 100, 2);
    s.top[1] = cluster_at(6, 1000, 2);
    s.bottom[0] = cluster_at(-5, 500, 3);
    s.bottom[1] = cluster_at(-6, 500, 2);
    frame_step(s);
    s.bottom[1] = cluster_at(-6, 99, 2);
    frame_step(s);
    s = bare();
    s.top[0] = cluster_at(5, 100, 2);
    s.top[1] = cluster_at(6, 1001, 2);
    s.bottom[0] = cluster_at(-5, 500, 3);
    s.bottom[1] = cluster_at(-6, 500, 2);
    s.bottom[2] = cluster_at(-7, 500, 2);
    frame_step(s);
    s = bare();
    s.top[0] = cluster_at(5, 100, 2);
    s.top[1] = cluster_at(6, 1000, 2);
    s.top[2] = cluster_at(7, 500, 1);
    s.bottom[0] = cluster_at(-5, 500, 3);
    s.bottom[1] = cluster_at(-6, 500, 2);
    frame_step(s);
    s = bare();
    s.top[0] = cluster_at(5, 100, 2);
    s.top[1] = cluster_at(6, 1000, 2);
    s.top[2] = cluster_at(7, 500, 2);
    frame_step(s);
    s.bottom[0] = cluster_at(-5, 500, 2);
    frame_step(s);

    // Hodoscope coincidence in the top half, with the layers a frame apart
    s = bare();
    s.tiles[tile_index(1, 0, 1)] = 100;
    s.tiles[tile_index(1, 1, 1)] = 100;
    frame_step(s);
    s = bare();
    s.tiles[tile_index(1, 0, 1)] = 100;
    s.tiles[tile_index(0, 1, 1)] = 100;
    frame_step(s);
    quiet_frames(5);
    expect_fire(at, 4, 1'b1, "every minimum met");
    expect_fire(at + 1, 4, 1'b0, "total one short");
    expect_fire(at + 2, 4, 1'b0, "top one short");
    expect_fire(at + 3, 4, 1'b1, "hit count cut");
    expect_fire(at + 4, 4, 1'b0, "bottom one short");
    expect_fire(at + 5, 4, 1'b1, "bottom at its minimum");
    expect_fire(at + 6, FIRE_HODO, 1'b1, "both top layers");
    expect_fire(at + 7, FIRE_HODO, 1'b0, "one top layer");

    // Window of sixteen frames
    c.mult.window = MULT_WINDOW_W'(16);
    c.mult.top_min = MULT_HALF_W'(3);
    c.mult.bottom_min = MULT_HALF_W'(0);
    c.mult.total_min = MULT_TOTAL_W'(3);
    commit(c);
    finish_commit();
    repeat (20) frame_step(bare());
    at = frame;
    for (int i = 0; i < 20; i++) begin
      s = bare();
      if (i == 0 || i == 7 || i == 15) s.top[1] = cluster_at(8, 300, 4);
      frame_step(s);
    end
    quiet_frames(5);
    expect_fire(at + 14, 4, 1'b0, "two in the window");
    expect_fire(at + 15, 4, 1'b1, "three, the first at the window edge");
    expect_fire(at + 16, 4, 1'b0, "the first has left the window");
    report("multiplicity");
  endtask

  // LFSR state after a number of steps from the restart value 1, by the recurrence of the spec
  function automatic logic [31:0] lfsr_after(int steps);
    logic [31:0] state;
    state = 32'd1;
    repeat (steps) state = (state >> 1) ^ (state[0] ? 32'h8020_0003 : 32'h0000_0000);
    return state;
  endfunction

  task automatic case_pulser();
    localparam int DEEP = 46;
    cfg_t c;
    int   at;
    c = base_cfg();
    c.calib.pulser_enable = 1'b1;
    c.calib.pulser_step = 32'h1000_0000;
    commit(c);
    at = commit_target;
    while (frame < at + 16 * 20 + 1) frame_step(quiet());
    quiet_frames(5);
    for (int f = at; f <= at + 16 * 20; f++) begin
      expect_fire(f, FIRE_PULSER, (f - at) % 16 == 15, "periodic pulser");
    end

    // Random mode, threshold just above the first LFSR state
    c.calib.pulser_random = 1'b1;
    c.calib.pulser_step   = 32'h8020_0004;
    commit(c);
    at = commit_target;
    while (frame < at + 4) frame_step(quiet());
    quiet_frames(5);
    expect_fire(at, FIRE_PULSER, 1'b1, "first LFSR state 80200003");
    expect_fire(at + 1, FIRE_PULSER, 1'b0, "second LFSR state C0300002");
    expect_fire(at + 2, FIRE_PULSER, 1'b1, "third LFSR state 60180001");

    // A state equal to the threshold is not below it
    c.calib.pulser_step = 32'h8020_0003;
    commit(c);
    at = commit_target;
    while (frame < at + 4) frame_step(quiet());
    quiet_frames(5);
    expect_fire(at, FIRE_PULSER, 1'b0, "LFSR state equal to the threshold");
    expect_fire(at + 2, FIRE_PULSER, 1'b1, "LFSR state below the threshold");

    // Deep in the sequence, a threshold equal to the state and one above it
    for (int above = 0; above <= 1; above++) begin
      c.calib.pulser_step = lfsr_after(DEEP) + 32'(above);
      commit(c);
      at = commit_target;
      while (frame < at + DEEP + 2) frame_step(quiet());
      quiet_frames(5);
      for (int k = 0; k <= DEEP + 1; k++) begin
        expect_fire(at + k, FIRE_PULSER, lfsr_after(k + 1) < c.calib.pulser_step, $sformatf(
                    "LFSR state %08h against threshold %08h", lfsr_after(k + 1), c.calib.pulser_step
                    ));
      end
      expect_fire(at + DEEP - 1, FIRE_PULSER, above == 1, $sformatf(
                  "LFSR state %08h, threshold %0d above it", lfsr_after(DEEP), above));
    end

    // Long runs against the model
    c.calib.pulser_step = 32'h4000_0000;
    commit(c);
    quiet_frames(300);
    c.calib.pulser_random = 1'b0;
    c.calib.pulser_step   = 32'h5555_5556;
    commit(c);
    quiet_frames(100);
    report("pulser");
  endtask

  task automatic case_commit();
    cfg_t c;
    stim_t s;
    int at;
    c = base_cfg();
    c.hodo.persist = 3'd1;
    c.mult.enable = 1'b1;
    c.mult.emin = SUM_W'(100);
    c.mult.window = MULT_WINDOW_W'(4);
    c.mult.top_min = MULT_HALF_W'(2);
    commit(c);
    finish_commit();

    // Longer persistence and a tighter cut, with a hit and two clusters just before C
    c.hodo.persist = 3'd7;
    c.mult.emin = SUM_W'(5000);
    commit(c);
    at = commit_target;
    while (frame < at - 2) frame_step(bare());
    s = bare();
    s.top[1] = cluster_at(9, 200, 3);
    frame_step(s);
    s.tiles[tile_index(0, 1, 2)] = 300;
    frame_step(s);
    quiet_frames(12);
    expect_layer(at - 1, 0, 2'b10, "hit before C");
    expect_layer(at + 6, 0, 2'b10, "hit before C, last frame under the new persistence");
    expect_layer(at + 7, 0, 2'b00, "hit before C, first frame after");
    expect_fire(at - 2, 4, 1'b0, "one cluster in the window");
    expect_fire(at - 1, 4, 1'b1, "two clusters in the window");
    expect_fire(at, 4, 1'b1, "window across C keeps the counts");
    expect_fire(at + 1, 4, 1'b1, "window across C, last frame");
    expect_fire(at + 2, 4, 1'b0, "the first cluster has left the window");
    report("commit");
  endtask

  // Random configuration, tables and traffic
  function automatic cfg_t random_cfg();
    cfg_t c;
    c = base_cfg();
    c.hodo.hit_threshold = E_W'($urandom_range(300, 0));
    c.hodo.tile_threshold = TILE_SUM_W'($urandom_range(600, 0));
    c.hodo.persist = PERSIST_W'($urandom());
    c.mult.enable = $urandom_range(3, 0) != 0;
    c.mult.emin = SUM_W'($urandom_range(2000, 0));
    c.mult.emax = SUM_W'(($urandom_range(3, 0) == 0) ? $urandom_range(SUM_LIMIT, 0) :
                         $urandom_range(SUM_LIMIT, int'(c.mult.emin)));
    c.mult.nmin = NHIT_W'($urandom_range(5, 0));
    c.mult.window = MULT_WINDOW_W'($urandom());
    c.mult.top_min = MULT_HALF_W'($urandom_range(8, 0));
    c.mult.bottom_min = MULT_HALF_W'($urandom_range(8, 0));
    c.mult.total_min = MULT_TOTAL_W'($urandom_range(14, 0));
    c.calib.led_enable = 1'($urandom());
    c.calib.cosmic_top_enable = 1'($urandom());
    c.calib.cosmic_bottom_enable = 1'($urandom());
    c.calib.hodo_top_enable = 1'($urandom());
    c.calib.hodo_bottom_enable = 1'($urandom());
    c.calib.pulser_enable = 1'($urandom());
    c.calib.pulser_random = 1'($urandom());
    c.calib.led_threshold = RAW_W'($urandom_range(300, 0));
    c.calib.cosmic_threshold = RAW_W'($urandom_range(300, 0));
    c.calib.cosmic_window = COSMIC_WINDOW_W'($urandom());
    case ($urandom_range(
        3, 0
    ))
      0: c.calib.pulser_step = '0;
      1: c.calib.pulser_step = PULSER_W'(1) << $urandom_range(31, 26);
      default: c.calib.pulser_step = $urandom();
    endcase
    return c;
  endfunction

  task automatic random_tables();
    for (int e = 0; e < MATCH_ENTRIES; e++) begin
      if ($urandom_range(1, 0) == 0) table_write(MATCH_ADDR + e, $urandom());
    end
    for (int e = 0; e < RANGE_ENTRIES; e++) begin
      int xmin;
      if ($urandom_range(1, 0) == 0) begin
        xmin = $urandom_range(63, 0) - 32;
        table_write(RANGE_ADDR + e, $urandom() & 'hFFFF_C0C0 | range_word(
                    xmin,
                    ($urandom_range(
                        4, 0
                    ) == 0) ? $urandom_range(
                        63, 0
                    ) - 32 : xmin + $urandom_range(
                        31 - xmin, 0)
                    ));
      end
    end
  endtask

  function automatic int near(int value, int limit);
    int result;
    result = value + $urandom_range(2, 0) - 1;
    if (result < 0) result = 0;
    if (result > limit) result = limit;
    return result;
  endfunction

  function automatic ref_cluster_t random_cluster(frame_cfg_t c);
    ref_cluster_t r;
    int x;
    x = 0;
    while (x == 0) x = $urandom_range(COLS / 2, 0) - COLS / 2 + $urandom_range(COLS / 2, 0);
    r = cluster_at(x, 0, 0);
    case ($urandom_range(
        3, 0
    ))
      0: r.energy = near(c.mult_emin, SUM_LIMIT);
      1: r.energy = near(c.mult_emax, SUM_LIMIT);
      2: r.energy = $urandom_range(SUM_LIMIT, 0);
      default: r.energy = $urandom_range(3000, 0);
    endcase
    r.nhits = ($urandom_range(1, 0) == 0) ? near(c.mult_nmin, 15) : $urandom_range(9, 0);
    return r;
  endfunction

  function automatic stim_t random_stim(bit skips);
    stim_t s;
    frame_cfg_t c;
    int count;
    c = model.cfg_for(frame);
    s = quiet();
    s.released = !(skips && $urandom_range(11, 0) == 0);
    for (int i = 0; i < NUM_TILES; i++) begin
      int pick;
      pick = $urandom_range(99, 0);
      if (pick < 3) s.tiles[i] = near(c.hit_threshold, E_LIMIT);
      else if (pick < 6) s.tiles[i] = near(c.tile_threshold / 2, E_LIMIT);
      else if (pick < 8) s.tiles[i] = near(c.tile_threshold, E_LIMIT);
      else if (pick < 9) s.tiles[i] = $urandom_range(E_LIMIT, 1);
    end
    for (int i = 0; i < NUM_AUX; i++) begin
      int pick;
      int threshold;
      threshold = (i == AUX_LED) ? c.led_threshold : c.cosmic_threshold;
      pick = $urandom_range(99, 0);
      if (pick < 4) s.aux[i] = near(threshold, 65535);
      else if (pick < 6) s.aux[i] = $urandom_range(65535, 0);
    end
    s.err = $urandom_range(19, 0) == 0;
    count = $urandom_range(MAX_CLUSTERS, 0);
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      s.top[slot] = (slot < count) ? random_cluster(c) : no_cluster();
    end
    count = $urandom_range(MAX_CLUSTERS, 0);
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      s.bottom[slot] = (slot < count) ? random_cluster(c) : no_cluster();
    end
    return s;
  endfunction

  task automatic case_random(int frames, bit skips);
    int done;
    done = 0;
    while (done < frames) begin
      while (commit_pending) begin
        frame_step(random_stim(skips));
        done++;
      end
      random_tables();
      while (tbl_ops.size() > 0) begin
        frame_step(random_stim(skips));
        done++;
      end
      commit(random_cfg());
      repeat ($urandom_range(
          80, 40
      )) begin
        frame_step(random_stim(skips));
        done++;
      end
    end
    report(skips ? "random with unreleased frames" : "random");
  endtask

  // Hits, clusters and cosmic pulses just before a reset must not count after it, even under a
  // commit that follows at once with the longest persistence and windows
  task automatic reset_carry_over(bit renumber);
    cfg_t  c;
    stim_t s;
    int    at;
    c = base_cfg();
    c.hodo.persist = 3'd7;
    c.mult.enable = 1'b1;
    c.mult.emin = SUM_W'(100);
    c.mult.window = MULT_WINDOW_W'(16);
    c.mult.top_min = MULT_HALF_W'(1);
    c.calib.cosmic_top_enable = 1'b1;
    c.calib.cosmic_bottom_enable = 1'b1;
    c.calib.cosmic_threshold = RAW_W'(100);
    c.calib.cosmic_window = COSMIC_WINDOW_W'(256);
    commit(c);
    finish_commit();
    s = quiet();
    s.tiles[tile_index(0, 0, 1)] = 200;
    s.aux[AUX_COSMIC_TOP] = 100;
    repeat (3) frame_step(s);
    frame_step(quiet());
    do_reset(1);

    // Restart the numbering just above a multiple of 65,536, as a new frame sync may, so that
    // frame numbers after the reset lie close to the reset value of every stored frame
    if (renumber) frame = (frame / 65536 + 1) * 65536 + 5;
    commit_after(c, 1);
    at = commit_target;

    // The frame before C counts under the reset cut, so it carries no cluster at all
    s = bare();
    s.top[0] = no_cluster();
    s.bottom[0] = no_cluster();
    frame_step(s);
    s = bare();
    s.aux[AUX_COSMIC_BOTTOM] = 100;
    frame_step(s);
    repeat (12) frame_step(bare());
    expect_layer(at, 0, 2'b00, "no hit persists across a reset");
    expect_fire(at, 4, 1'b0, "no cluster counts across a reset");
    expect_fire(at, FIRE_COSMIC, 1'b0, "no cosmic pulse counts across a reset");
  endtask

  // Reset in mid-traffic and while a commit is pending, then use every port at once
  task automatic case_reset();
    repeat (30) frame_step(random_stim(1'b0));
    do_reset(3);
    table_write(MATCH_ADDR + 1, 32'h0000_0ABC);
    table_read_back(MATCH_ADDR + 1);
    repeat (30) frame_step(random_stim(1'b0));
    commit(random_cfg());
    repeat (7) frame_step(random_stim(1'b0));
    do_reset(1);
    table_write(RANGE_ADDR + 3, range_word(-4, 9));
    table_read_back(RANGE_ADDR + 3);
    repeat (40) frame_step(random_stim(1'b0));

    reset_carry_over(1'b0);
    reset_carry_over(1'b1);
    report("reset");
  endtask

  initial begin
    model = new();
    foreach (match_shadow[e]) match_shadow[e] = 0;
    foreach (range_shadow[e]) range_shadow[e] = 0;
    foreach (flags_seen[f]) flags_seen[f] = 0;
    foreach (fires_seen[f]) fires_seen[f] = 0;
    tbl_expect = '0;
    repeat (3) tick();
    rst_n = 1'b1;

    case_hit_rule();
    case_persistence();
    case_tables();
    case_cosmic();
    case_multiplicity();
    case_pulser();
    case_commit();
    case_random(1500, 1'b0);
    case_reset();
    case_random(1500, 1'b1);

    // Drain the pipelines
    repeat (12) frame_step(quiet());
    repeat (40) tick();
    check(hodo_exp.size() == 0 && calib_exp.size() == 0, "expected outputs left over");

    // Every flag and source must have been seen set
    foreach (flags_seen[f]) check(flags_seen[f] > 0, $sformatf("flag %0d never set", f));
    foreach (fires_seen[f]) check(fires_seen[f] > 0, $sformatf("source %0d never set", f));
    $display("frames evaluated: %0d, flags set: %0d %0d %0d %0d, sources set: %0d %0d %0d %0d %0d",
             outputs_seen, flags_seen[0], flags_seen[1], flags_seen[2], flags_seen[3],
             fires_seen[0], fires_seen[1], fires_seen[2], fires_seen[3], fires_seen[4]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $error("hodo unit test failed");
    end
    $finish;
  end

endmodule

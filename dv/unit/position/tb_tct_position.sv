// Position unit test

module tb_tct_position;
  import tct_pkg::*;
  import tct_position_ref_pkg::*;

  localparam int START_FRAME = 65400;
  localparam int MAX_REPORTS = 30;
  localparam int DRAIN_CYCLES = POSITION_LATENCY + 8;
  localparam int E_LINE_MAX = 8191;

  typedef struct {
    frame_t                       frame;
    logic                         top;
    logic [MAX_CLUSTERS-1:0]      cluster_valid;
    cluster_t [MAX_CLUSTERS-1:0]  cluster;
    position_t [MAX_CLUSTERS-1:0] position;
    longint                       cycle;
  } expected_t;

  typedef struct {
    longint cycle;
    int     slot;
    longint value;
  } recip_check_t;

  localparam int RECIP_STAGE = 7;

  typedef enum {
    BUS_IDLE,
    BUS_WRITE,
    BUS_READ
  } bus_kind_e;

  typedef struct {
    bus_kind_e              kind;
    logic [TBL_INDEX_W-1:0] index;
    logic [APB_DATA_W-1:0]  data;
  } bus_op_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  frame_t in_frame = '0;
  logic in_top = 1'b0;
  logic [MAX_CLUSTERS-1:0] in_cluster_valid = '0;
  cluster_t [MAX_CLUSTERS-1:0] in_cluster = '0;
  cfg_t cfg = '0;
  logic commit_pending = 1'b0;
  frame_t commit_frame = '0;
  logic tbl_we = 1'b0;
  logic [TBL_INDEX_W-1:0] tbl_addr = '0;
  logic [APB_DATA_W-1:0] tbl_wdata = '0;
  logic [TBL_INDEX_W-1:0] tbl_raddr = '0;
  logic [APB_DATA_W-1:0] tbl_rdata;
  logic out_valid;
  frame_t out_frame;
  logic out_top;
  logic [MAX_CLUSTERS-1:0] out_cluster_valid;
  cluster_t [MAX_CLUSTERS-1:0] out_cluster;
  position_t [MAX_CLUSTERS-1:0] out_position;

  // Model state
  longint shadow_col[COLS];
  longint shadow_row[ROWS];
  longint active_col[COLS];
  longint active_row[ROWS];
  logic switched = 1'b0;
  expected_t expected[$];
  recip_check_t recip_checks[$];
  logic [MAX_CLUSTERS-1:0][RECIP_W-1:0] lane_recip;
  int recips_checked = 0;
  bus_op_t bus_ops[$];
  logic read_issued = 1'b0;
  logic [APB_DATA_W-1:0] read_issued_data;
  logic [TBL_INDEX_W-1:0] read_issued_index;
  logic read_due = 1'b0;
  logic [APB_DATA_W-1:0] read_due_data;
  logic [TBL_INDEX_W-1:0] read_due_index;
  logic release_reset = 1'b0;
  logic commit_change = 1'b0;
  logic commit_next = 1'b0;
  frame_t commit_next_frame = '0;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int reset_cycles = 0;
  int outputs_seen = 0;
  int reads_checked = 0;
  int commits_checked = 0;
  int switch_frames_differing = 0;
  frame_t frame = frame_t'(START_FRAME);

  always #1 clk = ~clk;

  tct_position u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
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
      .o_valid         (out_valid),
      .o_frame         (out_frame),
      .o_top           (out_top),
      .o_cluster_valid (out_cluster_valid),
      .o_cluster       (out_cluster),
      .o_position      (out_position)
  );

  // The reciprocal is a step of the specification, so it is checked inside each lane as well
  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_lane_probe
    assign lane_recip[slot] = u_dut.g_lane[slot].u_lane.recip;
  end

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

  function automatic string show(position_t position);
    return $sformatf(
        "sx %0d sy %0d x %0d y %0d radius %0d angle %0d",
        $signed(
            position.sx
        ),
        $signed(
            position.sy
        ),
        $signed(
            position.x
        ),
        $signed(
            position.y
        ),
        position.radius,
        $signed(
            position.angle
        )
    );
  endfunction

  // Compare every output half-frame and table read with the model
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_cycles > 0) begin
        check(!out_valid, "o_valid during reset");
      end
      reset_cycles <= reset_cycles + 1;
    end else begin
      reset_cycles <= 0;
      if (read_due) begin
        check(tbl_rdata == read_due_data, $sformatf(
              "table read %03h: %08h, expected %08h", read_due_index, tbl_rdata, read_due_data));
        reads_checked++;
      end
      while (recip_checks.size() > 0 && recip_checks[0].cycle <= cycle) begin
        recip_check_t item;
        item = recip_checks.pop_front();
        check(item.cycle == cycle && longint'(lane_recip[item.slot]) == item.value, $sformatf(
              "slot %0d: reciprocal %0d, expected %0d", item.slot, lane_recip[item.slot], item.value
              ));
        recips_checked++;
      end
      if (!out_valid) begin
        check(out_cluster_valid == '0, $sformatf(
              "cluster valid %b without o_valid", out_cluster_valid));
      end
      if (out_valid) begin
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("unexpected output frame %0d top %0d", out_frame, out_top));
        end else begin
          expected_t item;
          item = expected.pop_front();
          outputs_seen++;
          check(cycle - item.cycle == POSITION_LATENCY, $sformatf(
                "frame %0d top %0d: latency %0d", item.frame, item.top, cycle - item.cycle));
          check(out_frame == item.frame && out_top == item.top, $sformatf(
                "order: got frame %0d top %0d, expected frame %0d top %0d",
                out_frame,
                out_top,
                item.frame,
                item.top
                ));
          check(out_cluster_valid == item.cluster_valid, $sformatf(
                "frame %0d top %0d: cluster valid %b, expected %b",
                item.frame,
                item.top,
                out_cluster_valid,
                item.cluster_valid
                ));
          for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
            if (item.cluster_valid[slot]) begin
              check(out_cluster[slot] == item.cluster[slot], $sformatf(
                    "frame %0d top %0d slot %0d: cluster differs", item.frame, item.top, slot));
              check(out_position[slot] == item.position[slot], $sformatf(
                    "frame %0d top %0d slot %0d col %0d row %0d E %0d: %s, expected %s",
                    item.frame,
                    item.top,
                    slot,
                    item.cluster[slot].col,
                    item.cluster[slot].row,
                    item.cluster[slot].energy,
                    show(
                        out_position[slot]
                    ),
                    show(
                        item.position[slot]
                    )
                    ));
            end
          end
        end
      end
    end
    if (!rst_n) begin
      expected.delete();
      recip_checks.delete();
    end
    read_due = read_issued && rst_n;
    read_due_data = read_issued_data;
    read_due_index = read_issued_index;
    read_issued = 1'b0;
    cycle = cycle + 1;
  end

  function automatic logic frame_reached(frame_t value, frame_t target);
    frame_t difference;
    difference = value - target;
    return !difference[FRAME_W-1];
  endfunction

  function automatic void reset_model();
    for (int col = 0; col < COLS; col++) begin
      shadow_col[col] = default_col(col);
      active_col[col] = default_col(col);
    end
    for (int row = 0; row < ROWS; row++) begin
      shadow_row[row] = default_row(row);
      active_row[row] = default_row(row);
    end
    switched = 1'b0;
  endfunction

  // Position bits of an entry, the rest reading 0
  function automatic logic [GEO_W-1:0] entry_bits(longint value);
    return value[GEO_W-1:0];
  endfunction

  function automatic longint table_value(logic [TBL_INDEX_W-1:0] index);
    if (index >= TBL_GEO_COL_BASE && index < TBL_GEO_COL_BASE + COLS) begin
      return shadow_col[index-TBL_GEO_COL_BASE];
    end
    if (index >= TBL_GEO_ROW_BASE && index < TBL_GEO_ROW_BASE + ROWS) begin
      return shadow_row[index-TBL_GEO_ROW_BASE];
    end
    return 0;
  endfunction

  // Cluster from a 3x3 window of energies, cut at the edges and the beam gap
  function automatic cluster_t window_cluster(int col, int row, int energies[3][3]);
    cluster_t cluster;
    int total;
    int hits;
    cluster = '0;
    cluster.col = COL_W'(col);
    cluster.row = ROW_W'(row);
    cluster.top = row >= HALF_ROWS;
    total = 0;
    hits = 0;
    for (int dc = 0; dc < 3; dc++) begin
      for (int dr = 0; dr < 3; dr++) begin
        int c;
        int r;
        int e;
        c = col - 1 + dc;
        r = row - 1 + dr;
        e = energies[dc][dr];
        if (c < 0 || c >= COLS || r < 0 || r >= ROWS || ((r >= HALF_ROWS) != (row >= HALF_ROWS))) begin
          e = 0;
        end
        if (dc == 1 && dr == 1 && e == 0) e = 1;
        cluster.colsum[dc] = cluster.colsum[dc] + LINE_W'(e);
        cluster.rowsum[dr] = cluster.rowsum[dr] + LINE_W'(e);
        total += e;
        hits += (e != 0);
      end
    end
    cluster.energy = sum_t'(total);
    cluster.nhits = NHIT_W'(hits);
    cluster.align_err = 1'($urandom());
    cluster.overflow = 1'($urandom());
    return cluster;
  endfunction

  function automatic int random_energy();
    case ($urandom_range(
        5, 0
    ))
      0: return 0;
      1: return 1;
      2: return E_LINE_MAX;
      3: return $urandom_range(20, 1);
      default: return $urandom_range(E_LINE_MAX, 1);
    endcase
  endfunction

  function automatic cluster_t random_cluster(logic top);
    int energies[3][3];
    int col;
    int row;
    col = $urandom_range(COLS - 1, 0);
    row = top ? $urandom_range(ROWS - 1, HALF_ROWS) : $urandom_range(HALF_ROWS - 1, 0);
    foreach (energies[i, j]) begin
      energies[i][j] = random_energy();
    end
    return window_cluster(col, row, energies);
  endfunction

  // Random bits where no cluster is valid, which the unit must ignore
  function automatic cluster_t garbage_cluster();
    logic [$bits(cluster_t)+31:0] noise;
    for (int i = 0; i < $bits(cluster_t); i += 32) begin
      noise[i+:32] = $urandom();
    end
    return cluster_t'(noise[$bits(cluster_t)-1:0]);
  endfunction

  // Apply one table bus operation in this cycle
  task automatic drive_bus();
    bus_op_t op;
    tbl_we = 1'b0;
    tbl_raddr = $urandom();
    op.kind = BUS_IDLE;
    if (bus_ops.size() > 0 && !(bus_ops[0].kind == BUS_WRITE && commit_pending)) begin
      op = bus_ops.pop_front();
    end
    if (op.kind == BUS_READ && rst_n) begin
      tbl_raddr = op.index;
      read_issued = 1'b1;
      read_issued_data = APB_DATA_W'(entry_bits(table_value(op.index)));
      read_issued_index = op.index;
    end
    if (op.kind == BUS_WRITE) begin
      tbl_we = 1'b1;
      tbl_addr = op.index;
      tbl_wdata = op.data;
    end
  endtask

  // Model the effect of this cycle's write, after the cycle's reads and lookups
  function automatic void apply_write();
    if (!tbl_we || !rst_n) return;
    if (tbl_addr >= TBL_GEO_COL_BASE && tbl_addr < TBL_GEO_COL_BASE + COLS) begin
      shadow_col[tbl_addr-TBL_GEO_COL_BASE] = longint'($signed(tbl_wdata[GEO_W-1:0]));
    end
    if (tbl_addr >= TBL_GEO_ROW_BASE && tbl_addr < TBL_GEO_ROW_BASE + ROWS) begin
      shadow_row[tbl_addr-TBL_GEO_ROW_BASE] = longint'($signed(tbl_wdata[GEO_W-1:0]));
    end
  endfunction

  // Drive one cycle of the stream, valid or idle
  task automatic drive_cycle(logic valid, logic top, logic [MAX_CLUSTERS-1:0] cluster_valid,
                             cluster_t clusters[MAX_CLUSTERS]);
    expected_t item;
    @(negedge clk);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    if (commit_change) begin
      commit_pending = commit_next;
      commit_frame   = commit_next_frame;
      commit_change  = 1'b0;
    end
    drive_bus();
    in_valid = valid;
    in_frame = frame;
    in_top = top;
    in_cluster_valid = cluster_valid;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      clusters[slot].frame = frame;
      clusters[slot].top = top;
      in_cluster[slot] = cluster_valid[slot] ? clusters[slot] : garbage_cluster();
    end
    if (!commit_pending) begin
      switched = 1'b0;
    end
    if (rst_n && valid) begin
      if (commit_pending && !switched && frame_reached(frame, commit_frame)) begin
        int differing;
        differing = 0;
        for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
          if (cluster_valid[slot] && evaluate(
                  in_cluster[slot], active_col, active_row
              ) != evaluate(
                  in_cluster[slot], shadow_col, shadow_row
              )) begin
            differing++;
          end
        end
        if (differing > 0) switch_frames_differing++;
        active_col = shadow_col;
        active_row = shadow_row;
        switched   = 1'b1;
        commits_checked++;
      end
      item.frame = frame;
      item.top = top;
      item.cluster_valid = cluster_valid;
      item.cluster = in_cluster;
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        item.position[slot] = evaluate(in_cluster[slot], active_col, active_row);
      end
      item.cycle = cycle;
      expected.push_back(item);
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        if (cluster_valid[slot]) begin
          recip_check_t recip_item;
          recip_item.cycle = cycle + RECIP_STAGE;
          recip_item.slot  = slot;
          recip_item.value = reciprocal(longint'(in_cluster[slot].energy));
          recip_checks.push_back(recip_item);
        end
      end
    end
    apply_write();
  endtask

  task automatic send_half(logic top, logic [MAX_CLUSTERS-1:0] cluster_valid,
                           cluster_t clusters[MAX_CLUSTERS]);
    drive_cycle(1'b1, top, cluster_valid, clusters);
  endtask

  task automatic idle(int cycles);
    cluster_t clusters[MAX_CLUSTERS];
    foreach (clusters[slot]) clusters[slot] = garbage_cluster();
    repeat (cycles) drive_cycle(1'b0, 1'b0, MAX_CLUSTERS'($urandom()), clusters);
  endtask

  // One frame of random clusters, both halves, full by default
  task automatic random_frame(logic full = 1'b1);
    cluster_t top_clusters[MAX_CLUSTERS];
    cluster_t bottom_clusters[MAX_CLUSTERS];
    logic [MAX_CLUSTERS-1:0] top_valid;
    logic [MAX_CLUSTERS-1:0] bottom_valid;
    foreach (top_clusters[slot]) begin
      top_clusters[slot] = random_cluster(1'b1);
      bottom_clusters[slot] = random_cluster(1'b0);
    end
    top_valid = '1;
    bottom_valid = '1;
    if (!full) begin
      top_valid = MAX_CLUSTERS'((1 << $urandom_range(MAX_CLUSTERS, 0)) - 1);
      bottom_valid = MAX_CLUSTERS'((1 << $urandom_range(MAX_CLUSTERS, 0)) - 1);
    end
    send_half(1'b1, top_valid, top_clusters);
    send_half(1'b0, bottom_valid, bottom_clusters);
    frame++;
  endtask

  task automatic random_frames(int count, logic full = 1'b1);
    repeat (count) random_frame(full);
  endtask

  task automatic drain();
    idle(DRAIN_CYCLES);
    check(expected.size() == 0, $sformatf("%0d outputs missing", expected.size()));
    expected.delete();
  endtask

  task automatic report(string section);
    $display("%s: %0d passed, %0d failed so far, frame %0d", section, passed, failed, frame);
  endtask

  function automatic logic [APB_DATA_W-1:0] random_position(int mode);
    case (mode)
      0: return APB_DATA_W'($urandom());
      1: return APB_DATA_W'($urandom_range(1, 0) ? 16'h8000 : 16'h7FFF);
      2: return APB_DATA_W'($urandom_range(2, 0) == 0 ? 16'h0 : $urandom_range(3, 0) - 2);
      default: return APB_DATA_W'($urandom_range(16000, 0) - 8000);
    endcase
  endfunction

  // Queue writes of both whole tables
  task automatic queue_tables(int mode);
    bus_op_t op;
    op.kind = BUS_WRITE;
    for (int col = 0; col < COLS; col++) begin
      op.index = TBL_GEO_COL_BASE + TBL_INDEX_W'(col);
      op.data  = random_position(mode) | (APB_DATA_W'($urandom()) << GEO_W);
      bus_ops.push_back(op);
    end
    for (int row = 0; row < ROWS; row++) begin
      op.index = TBL_GEO_ROW_BASE + TBL_INDEX_W'(row);
      op.data  = random_position(mode) | (APB_DATA_W'($urandom()) << GEO_W);
      bus_ops.push_back(op);
    end
  endtask

  function automatic logic [TBL_INDEX_W-1:0] random_read_index();
    case ($urandom_range(
        5, 0
    ))
      0: return TBL_GEO_COL_BASE + TBL_INDEX_W'(COLS) + TBL_INDEX_W'($urandom_range(3, 0));
      1: return TBL_GEO_ROW_BASE + TBL_INDEX_W'(ROWS) + TBL_INDEX_W'($urandom_range(3, 0));
      2: return TBL_GEO_COL_BASE - TBL_INDEX_W'($urandom_range(3, 1));
      3: return TBL_INDEX_W'($urandom());
      4: return TBL_GEO_ROW_BASE + TBL_INDEX_W'($urandom_range(ROWS - 1, 0));
      default: return TBL_GEO_COL_BASE + TBL_INDEX_W'($urandom_range(COLS - 1, 0));
    endcase
  endfunction

  task automatic queue_reads(int count);
    bus_op_t op;
    op.kind = BUS_READ;
    op.data = '0;
    repeat (count) begin
      op.index = random_read_index();
      bus_ops.push_back(op);
    end
  endtask

  // Change the commit inputs with the next cycle driven
  function automatic void set_commit(logic pending, frame_t target);
    commit_change = 1'b1;
    commit_next = pending;
    commit_next_frame = target;
  endfunction

  // Commit at frame C with traffic at full rate around it
  task automatic commit_at(int lead, int tail, logic gap_at_commit = 1'b0);
    frame_t target;
    while (bus_ops.size() > 0) random_frame();
    target = frame + frame_t'(lead);
    set_commit(1'b1, target);
    while (frame != target) random_frame();
    if (gap_at_commit) begin
      idle(2);
      frame++;
    end
    repeat (tail) random_frame();
    set_commit(1'b0, target);
  endtask

  // Reset values, then the table bus alone
  task automatic test_defaults();
    queue_reads(40);
    random_frames(60);
    drain();
    report("defaults");
  endtask

  // Every seed position with energy in no neighbour, in each one alone and in all of them
  task automatic test_every_position();
    cluster_t pending[$];
    for (int col = 0; col < COLS; col++) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int pattern = 0; pattern < 10; pattern++) begin
          int energies[3][3];
          foreach (energies[i, j]) energies[i][j] = 0;
          energies[1][1] = $urandom_range(E_LINE_MAX, 1);
          if (pattern == 9) begin
            foreach (energies[i, j]) energies[i][j] = $urandom_range(E_LINE_MAX, 1);
          end else if (pattern > 0) begin
            int neighbour;
            neighbour = (pattern - 1 < 4) ? pattern - 1 : pattern;
            energies[neighbour/3][neighbour%3] = $urandom_range(E_LINE_MAX, 1);
          end
          pending.push_back(window_cluster(col, row, energies));
        end
      end
    end
    while (pending.size() > 0) begin
      cluster_t top_clusters[MAX_CLUSTERS];
      cluster_t bottom_clusters[MAX_CLUSTERS];
      int top_count;
      int bottom_count;
      top_count = 0;
      bottom_count = 0;
      foreach (top_clusters[slot]) begin
        top_clusters[slot] = random_cluster(1'b1);
        bottom_clusters[slot] = random_cluster(1'b0);
      end
      while (pending.size() > 0 && (top_count < MAX_CLUSTERS || bottom_count < MAX_CLUSTERS)) begin
        if (pending[0].top && top_count < MAX_CLUSTERS) begin
          top_clusters[top_count++] = pending.pop_front();
        end else if (!pending[0].top && bottom_count < MAX_CLUSTERS) begin
          bottom_clusters[bottom_count++] = pending.pop_front();
        end else begin
          break;
        end
      end
      send_half(1'b1, MAX_CLUSTERS'((1 << top_count) - 1), top_clusters);
      send_half(1'b0, MAX_CLUSTERS'((1 << bottom_count) - 1), bottom_clusters);
      frame++;
    end
    drain();
    report("every position");
  endtask

  // Commits of new tables in mid-traffic, with reads and extreme contents
  task automatic test_commits();
    for (int round = 0; round < 12; round++) begin
      queue_tables(round % 4);
      queue_reads(20);
      commit_at($urandom_range(12, 1), $urandom_range(6, 1), round == 5);
      queue_reads(10);
      random_frames(20, round % 2 == 0);
    end
    drain();
    report("commits");
  endtask

  // A commit whose frame C is already past when the request arrives
  task automatic test_late_commit();
    queue_tables(3);
    while (bus_ops.size() > 0) random_frame();
    set_commit(1'b1, frame - frame_t'(3));
    random_frames(10);
    set_commit(1'b0, frame - frame_t'(13));
    random_frames(10);
    drain();
    report("late commit");
  endtask

  // Queue one value for every entry of both tables
  task automatic queue_uniform_tables(logic [GEO_W-1:0] col_value, logic [GEO_W-1:0] row_value);
    bus_op_t op;
    op.kind = BUS_WRITE;
    for (int col = 0; col < COLS; col++) begin
      op.index = TBL_GEO_COL_BASE + TBL_INDEX_W'(col);
      op.data  = APB_DATA_W'(col_value);
      bus_ops.push_back(op);
    end
    for (int row = 0; row < ROWS; row++) begin
      op.index = TBL_GEO_ROW_BASE + TBL_INDEX_W'(row);
      op.data  = APB_DATA_W'(row_value);
      bus_ops.push_back(op);
    end
  endtask

  // Cluster of energy E, centre first, inside the array and away from the beam gap
  function automatic cluster_t energy_cluster(int energy, logic top);
    int energies[3][3];
    int remaining;
    int order[9] = '{4, 0, 1, 2, 3, 5, 6, 7, 8};
    remaining = energy;
    foreach (order[n]) begin
      int share;
      share = (remaining > E_LINE_MAX) ? E_LINE_MAX : remaining;
      energies[order[n]/3][order[n]%3] = share;
      remaining -= share;
    end
    return window_cluster(
        $urandom_range(
            COLS - 2, 1
        ),
        top ? $urandom_range(
            ROWS - 2, HALF_ROWS + 1
        ) : $urandom_range(
            HALF_ROWS - 2, 1
        ),
        energies
    );
  endfunction

  // Every cluster energy with the tables at full scale, where the centroid shows the reciprocal
  // to the last step the field holds
  task automatic test_every_energy();
    logic [GEO_W-1:0] extremes[3][2] = '{
        '{16'h7FFF, 16'h7FFF},
        '{16'h8000, 16'h8000},
        '{16'h7FFF, 16'h8000}
    };
    foreach (extremes[set]) begin
      int energy;
      queue_uniform_tables(extremes[set][0], extremes[set][1]);
      commit_at(1, 1);
      energy = 1;
      while (energy <= 9 * E_LINE_MAX) begin
        cluster_t top_clusters[MAX_CLUSTERS];
        cluster_t bottom_clusters[MAX_CLUSTERS];
        foreach (top_clusters[slot]) begin
          top_clusters[slot] = energy_cluster(energy, 1'b1);
          bottom_clusters[slot] = energy_cluster(energy + MAX_CLUSTERS, 1'b0);
          energy++;
        end
        energy += MAX_CLUSTERS;
        send_half(1'b1, '1, top_clusters);
        send_half(1'b0, '1, bottom_clusters);
        frame++;
      end
    end
    drain();
    report("every energy");
  endtask

  // Reset in mid-traffic, then a table access in the first cycle after it
  task automatic test_reset();
    bus_op_t op;
    queue_tables(0);
    commit_at(4, 3);
    random_frames(5);
    @(negedge clk);
    rst_n = 1'b0;
    random_frames(3);
    idle(1);
    reset_model();
    op.kind  = BUS_READ;
    op.index = TBL_GEO_COL_BASE + TBL_INDEX_W'($urandom_range(COLS - 1, 0));
    bus_ops.push_front(op);
    release_reset = 1'b1;
    random_frames(30);
    drain();
    report("reset");
  endtask

  // Random traffic with gaps and partial halves
  task automatic test_random_traffic();
    for (int round = 0; round < 20; round++) begin
      random_frames($urandom_range(20, 1), 1'b0);
      idle(2 * $urandom_range(3, 0));
      if (round % 5 == 0) begin
        queue_tables($urandom_range(3, 0));
        commit_at($urandom_range(5, 1), 2);
      end
    end
    drain();
    report("random traffic");
  endtask

  initial begin
    reset_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    test_defaults();
    test_every_position();
    test_commits();
    test_late_commit();
    test_every_energy();
    test_reset();
    test_random_traffic();
    check(commits_checked >= 15, $sformatf("only %0d commits reached", commits_checked));
    check(switch_frames_differing >= 14, $sformatf(
          "only %0d commit frames had clusters that the new tables change", switch_frames_differing
          ));
    $display(
        "%0d outputs, %0d reciprocals, %0d table reads, %0d commits, %0d commit frames changed by new tables",
        outputs_seen, recips_checked, reads_checked, commits_checked, switch_frames_differing);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

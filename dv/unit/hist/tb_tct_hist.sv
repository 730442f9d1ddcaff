// Histogram unit test

module tb_tct_hist;
  import tct_pkg::*;

  localparam int MAX_REPORTS = 30;
  localparam int RESULT_DELAY = RAM_READ_LATENCY + 1;
  localparam int READ_SPACING = RAM_READ_LATENCY + 1;
  localparam int HIST_WAIT_STATES = 3;
  localparam int COUNT_DELAY = 2;
  localparam int ENERGY_MAX = (1 << SUM_W) - 1;

  // A second unit with 6-bit counters wraps every 64 counts
  localparam int NARROW_W = 6;
  localparam logic [COUNTER_W-1:0] NARROW_MASK = COUNTER_W'((1 << NARROW_W) - 1);

  typedef struct {
    int crystal;
    int energy;
  } hit_t;

  // Bins of one cycle's clusters, -1 where the filter leaves a cluster out
  typedef struct {
    int rate[$];
    int energy[$];
  } presented_t;

  // One APB transfer and what it must return
  typedef struct {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
  } transfer_t;

  typedef struct {
    logic snapshot;
    logic clear;
  } monitor_event_t;

  typedef struct {
    longint    due;
    logic [APB_ADDR_W-1:0] addr;
    logic [COUNTER_W-1:0]  value;
  } read_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        valid = 1'b0;
  frame_t                      frame = '0;
  logic     [MAX_CLUSTERS-1:0] cluster_valid = '0;
  cluster_t [MAX_CLUSTERS-1:0] cluster = '0;
  cfg_t                        cfg = '0;
  logic                        commit_pending = 1'b0;
  frame_t                      commit_frame = '0;
  logic                        mon_clear = 1'b0;
  logic                        mon_read = 1'b0;
  logic     [  APB_ADDR_W-1:0] mon_addr = '0;
  logic     [  APB_DATA_W-1:0] mon_rdata;
  logic     [  APB_DATA_W-1:0] narrow_rdata;

  // Register block in front of the unit
  logic                        apb_mode = 1'b0;
  logic                        psel = 1'b0;
  logic                        penable = 1'b0;
  logic                        pwrite = 1'b0;
  logic     [  APB_ADDR_W-1:0] paddr = '0;
  logic     [  APB_DATA_W-1:0] pwdata = '0;
  logic     [  APB_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        src_valid = 1'b0;
  logic     [ NUM_SOURCES-1:0] src = '0;
  logic                        csr_mon_read;
  logic     [  APB_ADDR_W-1:0] csr_mon_addr;
  logic                        csr_mon_clear;
  logic                        csr_mon_snapshot;
  logic                        hist_read;
  logic     [  APB_ADDR_W-1:0] hist_addr;
  logic                        hist_clear;

  assign hist_read  = apb_mode ? csr_mon_read : mon_read;
  assign hist_addr  = apb_mode ? csr_mon_addr : mon_addr;
  assign hist_clear = apb_mode ? csr_mon_clear : mon_clear;

  /* verilator lint_off PINCONNECTEMPTY */
  tct_csr u_csr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (4'hF),
      .i_pprot         (3'b000),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (),
      .i_frame         (frame),
      .i_phase         (cycle[0]),
      .i_rel_valid     (1'b0),
      .i_rel_frame     ('0),
      .i_rel_next      ('0),
      .i_synced        (1'b1),
      .i_sync_frame    ('0),
      .i_sync_mismatch (1'b0),
      .i_link_locked   ('0),
      .i_tbl_rdata     ('0),
      .i_mon_rdata     (mon_rdata),
      .i_evt_align_err (1'b0),
      .i_evt_overflow  (1'b0),
      .i_evt_late      (1'b0),
      .i_evt_l1a_drop  (1'b0),
      .i_evt_trunc     (1'b0),
      .i_src_valid     (src_valid),
      .i_src           (src),
      .o_cfg           (),
      .o_commit_pending(),
      .o_commit_frame  (),
      .o_out_enable    (),
      .o_tbl_we        (),
      .o_tbl_addr      (),
      .o_tbl_wdata     (),
      .o_tbl_raddr     (),
      .o_mon_snapshot  (csr_mon_snapshot),
      .o_mon_clear     (csr_mon_clear),
      .o_mon_addr      (csr_mon_addr),
      .o_mon_read      (csr_mon_read)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  tct_hist dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bank_rst_n    ({RESET_HIST_BANKS{rst_n}}),
      .i_valid         (valid),
      .i_frame         (frame),
      .i_cluster_valid (cluster_valid),
      .i_cluster       (cluster),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_mon_clear     (hist_clear),
      .i_mon_read      (hist_read),
      .i_mon_addr      (hist_addr),
      .o_mon_rdata     (mon_rdata)
  );

  tct_hist #(
      .COUNT_W(NARROW_W)
  ) u_narrow (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bank_rst_n    ({RESET_HIST_BANKS{rst_n}}),
      .i_valid         (valid),
      .i_frame         (frame),
      .i_cluster_valid (cluster_valid),
      .i_cluster       (cluster),
      .i_cfg           (cfg),
      .i_commit_pending(commit_pending),
      .i_commit_frame  (commit_frame),
      .i_mon_clear     (hist_clear),
      .i_mon_read      (hist_read),
      .i_mon_addr      (hist_addr),
      .o_mon_rdata     (narrow_rdata)
  );

  always #1 clk = ~clk;

  // Reference state: the counts that a read in the current cycle returns
  longint unsigned ref_rate[NUM_XTALS];
  longint unsigned ref_energy[HIST_BINS];
  presented_t presented[longint];
  logic cleared_in[longint];
  logic reset_in[longint];
  cfg_hist_t ref_active;
  logic ref_switched = 1'b0;
  read_t reads[$];

  // Reference of the source scalers and of the APB port
  longint unsigned source_live[NUM_SOURCES];
  longint unsigned source_snap[NUM_SOURCES];
  monitor_event_t monitor_events[longint];
  transfer_t transfers[$];
  transfer_t transfer;
  int apb_state = 0;
  int apb_waits = 0;
  logic [APB_DATA_W-1:0] apb_expected;
  logic apb_error_expected;
  int apb_waits_expected;
  int transfers_checked = 0;
  int source_percent = 30;
  int pending_peak = 0;

  // Shadow registers as the register table gives them: field mask and current value
  logic [APB_DATA_W-1:0] register_mask[logic [APB_ADDR_W-1:0]];
  logic [APB_DATA_W-1:0] register_value[logic [APB_ADDR_W-1:0]];
  logic commit_pending_model = 1'b0;
  transfer_t last_transfer;
  logic last_transfer_ok = 1'b0;
  longint last_transfer_cycle = -10;
  int rate_peak = 0;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint last_read = -10;
  int reads_checked = 0;
  int wrapped_reads = 0;
  int clusters_sent = 0;

  // Traffic settings
  int cluster_percent = 100;
  int read_percent = 0;
  logic hammer_rate = 1'b0;
  logic hammer_energy = 1'b0;
  int fixed_crystal = -1;
  int fixed_energy = -1;
  int energy_span = 1 << 13;

  function automatic void check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("FAIL cycle %0d frame %0d: %s", cycle, frame, what);
      end
    end
  endfunction

  function automatic frame_t frame_distance(frame_t a, frame_t b);
    return a - b;
  endfunction

  // Histogram settings in force for a frame
  function automatic cfg_hist_t cfg_for(frame_t cluster_frame);
    if (commit_pending && !frame_distance(cluster_frame, commit_frame) [FRAME_W-1]) begin
      ref_switched = 1'b1;
      return cfg.hist;
    end
    return ref_active;
  endfunction

  function automatic int energy_bin(int energy, cfg_hist_t settings);
    int shifted;
    shifted = energy >> settings.energy_shift;
    return (shifted > HIST_BINS - 1) ? HIST_BINS - 1 : shifted;
  endfunction

  // Advance the reference to the current cycle, from what the cycle checked_before last presented
  function automatic void reference_step();
    longint source;
    source = cycle - COUNT_DELAY;
    if (reset_in.exists(cycle - 1)) begin
      foreach (ref_rate[c]) ref_rate[c] = 0;
      foreach (ref_energy[b]) ref_energy[b] = 0;
      presented.delete();
      return;
    end
    if (cleared_in.exists(cycle - 1)) begin
      foreach (ref_rate[c]) ref_rate[c] = 0;
      foreach (ref_energy[b]) ref_energy[b] = 0;
    end
    if (presented.exists(source)) begin
      foreach (presented[source].rate[i]) begin
        int crystal;
        int bin;
        crystal = presented[source].rate[i];
        bin = presented[source].energy[i];
        ref_rate[crystal] = (ref_rate[crystal] + 1) & 32'hFFFF_FFFF;
        if (bin >= 0) begin
          ref_energy[bin] = (ref_energy[bin] + 1) & 32'hFFFF_FFFF;
        end
      end
      presented.delete(source);
    end
  endfunction

  function automatic logic [COUNTER_W-1:0] reference_read(logic [APB_ADDR_W-1:0] addr);
    int word;
    if (addr >= MON_HIST_ENERGY_BASE) begin
      word = int'(addr - MON_HIST_ENERGY_BASE) / 4;
      return COUNTER_W'(ref_energy[word]);
    end
    word = int'(addr - MON_HIST_RATE_BASE) / 4;
    return COUNTER_W'(ref_rate[word]);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] rate_addr(int crystal);
    return MON_HIST_RATE_BASE + APB_ADDR_W'(4 * crystal);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] energy_addr(int bin);
    return MON_HIST_ENERGY_BASE + APB_ADDR_W'(4 * bin);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] random_addr();
    if ($urandom_range(3, 0) == 0) begin
      return energy_addr($urandom_range(HIST_BINS - 1, 0));
    end
    return rate_addr($urandom_range(NUM_XTALS - 1, 0));
  endfunction

  // Pick up to four distinct crystals of the half that this cycle carries
  function automatic void random_clusters(logic top, output hit_t hits[$]);
    int count;
    int used  [int];
    hits  = {};
    count = 0;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      if ($urandom_range(99, 0) < cluster_percent) begin
        count++;
      end
    end
    if (fixed_crystal >= 0 && (fixed_crystal % ROWS >= HALF_ROWS) == top) begin
      hit_t hit;
      hit.crystal = fixed_crystal;
      hit.energy  = (fixed_energy >= 0) ? fixed_energy : $urandom_range(energy_span - 1, 0);
      hits.push_back(hit);
      used[fixed_crystal] = 1;
    end
    while (hits.size() < count) begin
      hit_t hit;
      int   col;
      int   row;
      col = $urandom_range(COLS - 1, 0);
      row = $urandom_range(HALF_ROWS - 1, 0) + (top ? HALF_ROWS : 0);
      hit.crystal = col * ROWS + row;
      if (used.exists(hit.crystal)) begin
        continue;
      end
      used[hit.crystal] = 1;
      if (fixed_energy >= 0) begin
        hit.energy = fixed_energy;
      end else if ($urandom_range(9, 0) == 0) begin
        hit.energy = $urandom_range(ENERGY_MAX, 0);
      end else begin
        hit.energy = $urandom_range(energy_span - 1, 0);
      end
      hits.push_back(hit);
    end
  endfunction

  function automatic logic in_block(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] base,
                                    int words);
    return addr >= base && int'(addr - base) < 4 * words;
  endfunction

  function automatic void add_register(int addr, int width, logic [APB_DATA_W-1:0] reset_value,
                                       logic [APB_DATA_W-1:0] mask = '0);
    register_mask[APB_ADDR_W'(addr)]  = (mask != '0) ? mask : APB_DATA_W'((64'd1 << width) - 1);
    register_value[APB_ADDR_W'(addr)] = reset_value;
  endfunction

  // Every shadow register with its reset value, typed from the register table
  function automatic void reset_registers();
    register_mask.delete();
    register_value.delete();
    add_register('h1000, 7, 48);
    add_register('h1004, 11, 256);
    add_register('h1008, 7, 1);
    add_register('h100C, 13, 100);
    add_register('h1010, 3, 4);
    add_register('h1020, 5, 2);
    add_register('h1024, 5, 2);
    add_register('h1028, 12, 4095);
    add_register('h1030, 13, 0);
    add_register('h1034, 14, 0);
    add_register('h1038, 3, 0);
    add_register('h1040, 1, 0);
    add_register('h1044, 17, 0);
    add_register('h1048, 17, 'h1FFFF);
    add_register('h104C, 4, 0);
    add_register('h1050, 5, 1);
    add_register('h1054, 0, 0, 32'h00FF_7F7F);
    add_register('h1060, 7, 0);
    add_register('h1064, 16, 0);
    add_register('h1068, 16, 0);
    add_register('h106C, 9, 0);
    add_register('h1070, 32, 0);
    add_register('h1080, 0, 5, 32'h1F | (((32'd1 << XTAL_W) - 1) << 16));
    for (int i = 0; i < NUM_SINGLES; i++) begin
      add_register('h1100 + 'h40 * i, 7, 0);
      add_register('h1104 + 'h40 * i, 17, 0);
      add_register('h1108 + 'h40 * i, 17, 'h1FFFF);
      add_register('h110C + 'h40 * i, 4, 0);
      add_register('h1110 + 'h40 * i, 6, 'h20);
      for (int n = 0; n < 4; n++) begin
        add_register('h1114 + 'h40 * i + 4 * n, 32, 0);
      end
    end
    for (int i = 0; i < NUM_PAIRS; i++) begin
      add_register('h1200 + 'h40 * i, 5, 0);
      add_register('h1204 + 'h40 * i, 17, 0);
      add_register('h1208 + 'h40 * i, 17, 'h1FFFF);
      add_register('h120C + 'h40 * i, 4, 0);
      add_register('h1210 + 'h40 * i, 18, 0);
      add_register('h1214 + 'h40 * i, 18, 'h3FFFF);
      add_register('h1218 + 'h40 * i, 17, 'h1FFFF);
      add_register('h121C + 'h40 * i, 16, 0);
      add_register('h1220 + 'h40 * i, 17, 0);
      add_register('h1224 + 'h40 * i, 16, 'hFFFF);
      add_register('h1228 + 'h40 * i, 3, 4);
    end
    for (int b = 0; b < TRIG_BITS; b++) begin
      add_register('h1400 + 4 * b, 5, 31);
      add_register('h1480 + 4 * b, 16, 0);
    end
  endfunction

  // Entries of the table window that are in the map
  function automatic logic table_mapped(logic [APB_ADDR_W-1:0] addr);
    return in_block(addr, 16'h4000, NUM_CAL_ENTRIES) || in_block(addr, 16'h6000, COLS) ||
        in_block(addr, 16'h6200, ROWS) || in_block(addr, 16'h6400, 2 * TILES) ||
        in_block(addr, 16'h6600, 4 * TILES);
  endfunction

  // Bits of a table entry that the tables hold, the others read 0
  function automatic logic [APB_DATA_W-1:0] table_field_mask(logic [APB_ADDR_W-1:0] addr);
    if (addr >= 16'h6600) return 32'h0000_3F3F;
    if (addr >= 16'h6400) return APB_DATA_W'((1 << TILES) - 1);
    if (addr >= 16'h6000) return 32'h0000_FFFF;
    return '1;
  endfunction

  // Expected outcome of a transfer, taken in its setup cycle
  function automatic void expect_transfer(transfer_t request);
    logic follows_write;
    apb_expected = '0;
    apb_error_expected = 1'b0;
    apb_waits_expected = 0;
    follows_write = last_transfer_ok && last_transfer.write && last_transfer.addr == request.addr
        && last_transfer_cycle == cycle - 1;
    if (request.addr[1:0] != 2'b00) begin
      apb_error_expected = 1'b1;
    end else if (register_mask.exists(request.addr)) begin
      if (request.write) begin
        apb_error_expected = commit_pending_model;
        if (!commit_pending_model) begin
          register_value[request.addr] = request.data & register_mask[request.addr];
        end
      end else begin
        apb_expected = register_value[request.addr];
      end
    end else if (table_mapped(request.addr)) begin
      apb_error_expected = request.write && commit_pending_model;
      // No unit answers the table bus here, so only a read that follows its own write has data
      if (!request.write && follows_write) begin
        apb_expected = last_transfer.data & table_field_mask(request.addr);
      end
    end else if (request.addr == REG_COMMIT) begin
      apb_error_expected = request.write && request.data[0] && commit_pending_model;
      if (request.write && request.data[0]) begin
        commit_pending_model = 1'b1;
      end
    end else if (in_block(
            request.addr, MON_HIST_RATE_BASE, NUM_XTALS
        ) || in_block(
            request.addr, MON_HIST_ENERGY_BASE, HIST_BINS
        )) begin
      apb_error_expected = request.write;
      apb_waits_expected = request.write ? 0 : HIST_WAIT_STATES;
      apb_expected = request.write ? '0 : reference_read(request.addr);
    end else if (in_block(request.addr, MON_SOURCE_BASE, NUM_SOURCES)) begin
      apb_error_expected = request.write;
      if (!request.write) begin
        apb_expected = COUNTER_W'(source_snap[int'(request.addr-MON_SOURCE_BASE)/4]);
      end
    end else if (request.addr != REG_MON_CTRL) begin
      apb_error_expected = 1'b1;
    end
  endfunction

  // Start a transfer in a free cycle, or move a started one to its access phase
  function automatic void apb_drive();
    if (apb_state == 1) begin
      penable   = 1'b1;
      apb_state = 2;
      apb_waits = 0;
    end else if (apb_state == 0) begin
      psel = 1'b0;
      penable = 1'b0;
      if (rst_n && transfers.size() > 0) begin
        transfer = transfers.pop_front();
        psel = 1'b1;
        pwrite = transfer.write;
        paddr = transfer.addr;
        pwdata = transfer.data;
        expect_transfer(transfer);
        apb_state = 1;
      end
    end
  endfunction

  // Check a transfer in the cycle that completes it
  function automatic void apb_sample();
    longint apply;
    if (apb_state != 2) begin
      return;
    end
    if (pready !== 1'b1) begin
      apb_waits++;
      check(apb_waits <= HIST_WAIT_STATES, $sformatf(
            "transfer at 0x%04h waits %0d cycles", paddr, apb_waits));
      return;
    end
    check(pslverr === apb_error_expected, $sformatf(
          "transfer at 0x%04h: PSLVERR %b, expected %b", paddr, pslverr, apb_error_expected));
    check(apb_waits == apb_waits_expected, $sformatf(
          "transfer at 0x%04h: %0d wait states, expected %0d", paddr, apb_waits, apb_waits_expected
          ));
    if (!pwrite) begin
      check(prdata === apb_expected, $sformatf(
            "APB read of 0x%04h returned %0d, expected %0d", paddr, prdata, apb_expected));
    end
    if (pwrite && paddr == REG_MON_CTRL && !apb_error_expected) begin
      apply = (cycle[0] == 1'b1) ? cycle + 1 : cycle + 2;
      monitor_events[apply] = '{snapshot: pwdata[0], clear: pwdata[1]};
    end
    transfers_checked++;
    last_transfer = transfer;
    last_transfer_ok = !apb_error_expected;
    last_transfer_cycle = cycle;
    apb_state = 0;
  endfunction

  // Monitor requests and source bits of this cycle, after any read set up in it
  function automatic void source_step();
    if (monitor_events.exists(cycle)) begin
      if (monitor_events[cycle].snapshot) begin
        source_snap = source_live;
      end
      if (monitor_events[cycle].clear) begin
        foreach (source_live[i]) source_live[i] = 0;
        cleared_in[cycle] = 1'b1;
      end
      monitor_events.delete(cycle);
    end
    src_valid = rst_n && !cycle[0];
    for (int i = 0; i < NUM_SOURCES; i++) begin
      src[i] = $urandom_range(99, 0) < source_percent;
      if (src_valid && src[i]) begin
        source_live[i] = (source_live[i] + 1) & 32'hFFFF_FFFF;
      end
    end
    if (!rst_n) begin
      foreach (source_live[i]) source_live[i] = 0;
      foreach (source_snap[i]) source_snap[i] = 0;
      monitor_events.delete();
    end
  endfunction

  function automatic void queue_transfer(logic write, logic [APB_ADDR_W-1:0] addr,
                                         logic [APB_DATA_W-1:0] data = '0);
    transfers.push_back('{write: write, addr: addr, data: data});
  endfunction

  // Drive one cycle of traffic and reads, then check the results due in the next cycle
  task automatic step(logic clear = 1'b0, logic [APB_ADDR_W-1:0] read_addr = '1);
    logic top;
    hit_t hits[$];
    logic do_read;
    presented_t entry;
    cfg_hist_t settings;

    top = !cycle[0];
    valid = rst_n;
    cluster_valid = '0;
    cluster = '0;
    if (rst_n) begin
      random_clusters(top, hits);
      foreach (hits[i]) begin
        cluster_valid[i] = 1'b1;
        cluster[i].frame = frame;
        cluster[i].top = top;
        cluster[i].col = COL_W'(hits[i].crystal / ROWS);
        cluster[i].row = ROW_W'(hits[i].crystal % ROWS);
        cluster[i].energy = SUM_W'(hits[i].energy);
      end
      settings = cfg_for(frame);
      entry.rate = {};
      entry.energy = {};
      foreach (hits[i]) begin
        entry.rate.push_back(hits[i].crystal);
        if (!settings.filter_enable || hits[i].crystal == int'(settings.filter_crystal)) begin
          entry.energy.push_back(energy_bin(hits[i].energy, settings));
        end else begin
          entry.energy.push_back(-1);
        end
      end
      presented[cycle] = entry;
      clusters_sent += hits.size();
    end

    // Reads come at most every fourth cycle, which histogram reads over APB with their wait states
    // never beat
    do_read = 1'b0;
    if (!rst_n) begin
      check(read_addr == '1, "read requested in reset");
    end else if (cycle - last_read >= READ_SPACING) begin
      if (read_addr != '1) begin
        do_read = 1'b1;
      end else if (hammer_rate) begin
        do_read   = 1'b1;
        read_addr = rate_addr($urandom_range(NUM_XTALS - 1, 0));
      end else if (hammer_energy) begin
        do_read   = 1'b1;
        read_addr = energy_addr($urandom_range(HIST_BINS - 1, 0));
      end else if ($urandom_range(99, 0) < read_percent) begin
        do_read   = 1'b1;
        read_addr = random_addr();
      end
    end else if (read_addr != '1) begin
      check(1'b0, "read requested too soon after the last");
    end
    mon_read = do_read;
    mon_addr = do_read ? read_addr : APB_ADDR_W'($urandom());
    if (do_read) begin
      reads.push_back('{due: cycle + RESULT_DELAY, addr: read_addr,
                      value: reference_read(read_addr)});
      last_read = cycle;
    end

    mon_clear = clear;
    if (clear) begin
      cleared_in[cycle] = 1'b1;
    end
    if (!rst_n) begin
      reset_in[cycle] = 1'b1;
    end

    // Watch how full the busiest energy bin gets, to show that the sweep was slowed down
    if (hammer_rate && fixed_crystal >= 0) begin
      if (int'(dut.u_rate.pending_r[fixed_crystal]) > rate_peak) begin
        rate_peak = int'(dut.u_rate.pending_r[fixed_crystal]);
      end
    end
    if (hammer_energy && fixed_energy >= 0) begin
      int bin;
      bin = energy_bin(fixed_energy, ref_active);
      if (int'(dut.u_energy.pending_r[bin]) > pending_peak) begin
        pending_peak = int'(dut.u_energy.pending_r[bin]);
      end
    end

    apb_drive();
    source_step();
    #0.1;
    apb_sample();

    @(posedge clk);
    #0.25;
    cycle++;
    if (cycle[0] == 1'b0) begin
      frame++;
    end
    if (!rst_n) begin
      ref_active   = cfg_reset().hist;
      ref_switched = 1'b0;
      reset_registers();
      commit_pending_model = 1'b0;
      last_transfer_ok = 1'b0;
    end
    reference_step();

    // Check the result due now, and silence in every other cycle
    if (reads.size() > 0 && reads[0].due == cycle) begin
      read_t read;
      read = reads.pop_front();
      check(mon_rdata == read.value, $sformatf(
            "read of 0x%04h returned %0d, expected %0d", read.addr, mon_rdata, read.value));
      check(narrow_rdata == APB_DATA_W'(read.value & NARROW_MASK), $sformatf(
            "narrow read of 0x%04h returned %0d, expected %0d",
            read.addr,
            narrow_rdata,
            read.value & NARROW_MASK
            ));
      if (read.value > NARROW_MASK) begin
        wrapped_reads++;
      end
      reads_checked++;
    end else if (!apb_mode) begin
      check(mon_rdata == '0, $sformatf("read data %0d without a read", mon_rdata));
      check(narrow_rdata == '0, $sformatf("narrow read data %0d without a read", narrow_rdata));
    end
  endtask

  task automatic run_transfers();
    while (transfers.size() > 0 || apb_state != 0) begin
      step();
    end
    step();
  endtask

  function automatic logic [APB_ADDR_W-1:0] source_addr(int source);
    return MON_SOURCE_BASE + APB_ADDR_W'(4 * source);
  endfunction

  function automatic void queue_reads(int count);
    for (int i = 0; i < count; i++) begin
      unique case ($urandom_range(
          3, 0
      ))
        0: queue_transfer(1'b0, source_addr($urandom_range(NUM_SOURCES - 1, 0)));
        1: queue_transfer(1'b0, energy_addr($urandom_range(HIST_BINS - 1, 0)));
        default: queue_transfer(1'b0, rate_addr($urandom_range(NUM_XTALS - 1, 0)));
      endcase
    end
  endfunction

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Reset in the middle of traffic, with a read in the first cycle after it
  task automatic reset_pulse(int length);
    reads.delete();
    rst_n = 1'b0;
    repeat (length) step();
    rst_n = 1'b1;
    step(1'b0, rate_addr($urandom_range(NUM_XTALS - 1, 0)));
  endtask

  // Read every bin, leaving traffic as it is
  task automatic read_all(string section);
    int   checked_before;
    int   saved_percent;
    logic saved_rate;
    logic saved_energy;
    saved_percent = read_percent;
    saved_rate = hammer_rate;
    saved_energy = hammer_energy;
    read_percent = 0;
    hammer_rate = 1'b0;
    hammer_energy = 1'b0;
    run(RESULT_DELAY + 1);
    checked_before = reads_checked;
    for (int crystal = 0; crystal < NUM_XTALS; crystal++) begin
      step(1'b0, rate_addr(crystal));
      run(READ_SPACING - 1);
    end
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      step(1'b0, energy_addr(bin));
      run(READ_SPACING - 1);
    end
    run(RESULT_DELAY + 1);
    check(reads_checked - checked_before == NUM_XTALS + HIST_BINS, {section, ": every bin read once"
          });
    $display("%s: every bin read, %0d passed, %0d failed so far, %0d clusters sent", section,
             passed, failed, clusters_sent);
    read_percent  = saved_percent;
    hammer_rate   = saved_rate;
    hammer_energy = saved_energy;
  endtask

  // Commit new settings at a frame a few frames ahead, then release the commit
  task automatic commit(cfg_hist_t settings, int lead);
    cfg.hist = settings;
    commit_frame = frame + FRAME_W'(lead);
    commit_pending = 1'b1;
    run(2 * (lead + 8));
    commit_pending = 1'b0;
    if (ref_switched) begin
      ref_active = settings;
    end
    ref_switched = 1'b0;
  endtask

  function automatic cfg_hist_t settings(int shift, logic filter, int crystal);
    cfg_hist_t result;
    result.energy_shift   = HIST_SHIFT_W'(shift);
    result.filter_enable  = filter;
    result.filter_crystal = XTAL_W'(crystal);
    return result;
  endfunction

  initial begin
    cfg = cfg_reset();
    ref_active = cfg.hist;
    foreach (ref_rate[c]) ref_rate[c] = 0;
    foreach (ref_energy[b]) ref_energy[b] = 0;

    // Reset, then a read in the first cycle after it
    repeat (3) step();
    rst_n = 1'b1;
    step(1'b0, rate_addr(0));
    run(4);
    $display("reset: %0d passed, %0d failed", passed, failed);

    // Full load with random reads racing the updates
    cluster_percent = 100;
    read_percent = 40;
    run(8000);
    read_all("full load");

    // Reads as often as allowed to each bank, which slows its sweep the most
    hammer_rate   = 1'b1;
    fixed_crystal = ROWS + 1;
    run(6000);
    fixed_crystal = -1;
    hammer_rate   = 1'b0;
    $display("hammered sweep: busiest crystal held %0d pending counts", rate_peak);
    check(rate_peak >= 4 * (NUM_XTALS / 8) / 2,
          "the hammered crystal never held the counts of a slowed sweep");
    hammer_energy = 1'b1;
    fixed_energy  = 100;
    run(6000);
    hammer_energy = 1'b0;
    fixed_energy  = -1;
    $display("hammered sweep: busiest energy bin held %0d pending counts", pending_peak);
    check(pending_peak >= 4 * 4 * (HIST_BINS / 8),
          "the hammered energy bin never held the counts of a slowed sweep");
    read_all("hammered sweep");

    // One crystal seeded in every frame, next to full traffic
    fixed_crystal = HALF_COLS * ROWS + HALF_ROWS + 1;
    cluster_percent = 60;
    read_percent = 50;
    run(4000);
    read_all("one crystal");
    fixed_crystal   = 0;
    cluster_percent = 0;
    run(2000);
    read_all("one crystal alone");
    fixed_crystal = -1;

    // Clear during traffic, with reads of a busy bin checked_before, at and after the clear
    cluster_percent = 100;
    read_percent = 0;
    fixed_crystal = 2 * ROWS + HALF_ROWS;
    run(3000);
    for (int offset = -3; offset <= 3; offset++) begin
      run(200);
      if (offset < 0) begin
        step(1'b0, rate_addr(fixed_crystal));
        run(-offset - 1);
        step(1'b1);
      end else if (offset == 0) begin
        step(1'b1, rate_addr(fixed_crystal));
      end else begin
        step(1'b1);
        run(offset - 1);
        step(1'b0, rate_addr(fixed_crystal));
      end
      run(READ_SPACING - 1);
      step(1'b0, energy_addr(0));
    end
    fixed_crystal = -1;
    read_percent  = 40;
    run(3000);
    step(1'b1);
    run(1000);
    read_all("clear during traffic");

    // Commits of the energy shift and the single-crystal filter
    energy_span = 1 << 17;
    commit(settings(9, 1'b0, 0), 3);
    run(1000);
    energy_span = 1 << 12;
    commit(settings(0, 1'b1, 3 * ROWS + 2), 5);
    fixed_crystal = 3 * ROWS + 2;
    run(2000);
    commit(settings(4, 1'b0, 0), 2);
    fixed_crystal = -1;
    run(1000);
    read_all("commit");

    // Reset in mid-traffic, twice, with traffic resuming at once
    run(3000);
    reset_pulse(1);
    run(3000);
    reset_pulse(5);
    run(2000);
    read_all("reset in mid-traffic");

    // Through the register block: wait state, errors, source scalers, snapshot and clear
    read_percent = 0;
    run(RESULT_DELAY + 1);
    apb_mode = 1'b1;
    cluster_percent = 100;
    run(10);
    queue_reads(200);
    queue_transfer(1'b1, rate_addr(3), 32'd5);
    queue_transfer(1'b1, source_addr(0), 32'd5);
    queue_transfer(1'b0, rate_addr(NUM_XTALS));
    queue_transfer(1'b0, energy_addr(HIST_BINS));
    queue_transfer(1'b0, source_addr(NUM_SOURCES));
    queue_transfer(1'b0, rate_addr(7) + 2);
    queue_transfer(1'b1, REG_MON_CTRL, 32'h1);
    queue_reads(40);
    for (int i = 0; i < NUM_SOURCES; i++) begin
      queue_transfer(1'b0, source_addr(i));
    end
    queue_transfer(1'b1, REG_MON_CTRL, 32'h3);
    for (int i = 0; i < 6; i++) begin
      queue_transfer(1'b0, rate_addr(i * ROWS + HALF_ROWS));
    end
    queue_reads(100);
    queue_transfer(1'b1, REG_MON_CTRL, 32'h2);
    queue_transfer(1'b1, REG_MON_CTRL, 32'h1);
    for (int i = 0; i < NUM_SOURCES; i++) begin
      queue_transfer(1'b0, source_addr(i));
    end
    queue_reads(200);
    run_transfers();
    $display("register block: %0d transfers checked, %0d passed, %0d failed so far",
             transfers_checked, passed, failed);

    // Every shadow register: reset value, then values through its field mask
    begin
      logic [APB_ADDR_W-1:0] addrs[$];
      int gaps[$];
      foreach (register_mask[addr]) addrs.push_back(addr);
      foreach (addrs[i]) queue_transfer(1'b0, addrs[i]);
      foreach (addrs[i]) begin
        queue_transfer(1'b1, addrs[i], $urandom());
        queue_transfer(1'b0, addrs[i]);
      end
      foreach (addrs[i]) begin
        queue_transfer(1'b1, addrs[i], '1);
        queue_transfer(1'b0, addrs[i]);
      end
      run_transfers();
      $display("shadow registers: %0d checked, %0d passed, %0d failed so far", addrs.size(),
               passed, failed);

      // Holes in the map, and the first and last entry of every table and one past its end
      gaps = '{'h1014, 'h102C, 'h103C, 'h1058, 'h1074, 'h1084, 'h1124, 'h122C, 'h1500, 'h7FFC};
      gaps.push_back('h1200 + 'h40 * NUM_PAIRS);
      if (NUM_SINGLES < 4) gaps.push_back('h1100 + 'h40 * NUM_SINGLES);
      gaps.push_back('h4000 + 4 * NUM_CAL_ENTRIES);
      gaps.push_back('h6000 + 4 * COLS);
      gaps.push_back('h6200 + 4 * ROWS);
      gaps.push_back('h6400 + 4 * 2 * TILES);
      gaps.push_back('h6600 + 4 * 4 * TILES);
      foreach (gaps[i]) begin
        queue_transfer(1'b0, APB_ADDR_W'(gaps[i]));
        queue_transfer(1'b1, APB_ADDR_W'(gaps[i]), 32'd1);
      end
      run_transfers();
    end
    for (int t = 0; t < 5; t++) begin
      int bases[5];
      int sizes[5];
      bases = '{'h4000, 'h6000, 'h6200, 'h6400, 'h6600};
      sizes = '{NUM_CAL_ENTRIES, COLS, ROWS, 2 * TILES, 4 * TILES};
      queue_transfer(1'b1, APB_ADDR_W'(bases[t]), $urandom());
      queue_transfer(1'b0, APB_ADDR_W'(bases[t]));
      queue_transfer(1'b1, APB_ADDR_W'(bases[t] + 4 * (sizes[t] - 1)), $urandom());
      queue_transfer(1'b0, APB_ADDR_W'(bases[t] + 4 * (sizes[t] - 1)));
    end
    run_transfers();

    // A commit that stays pending refuses shadow, table and commit writes
    queue_transfer(1'b1, REG_COMMIT, 32'd1);
    queue_transfer(1'b1, 16'h1000, 32'd20);
    queue_transfer(1'b1, 16'h1080, 32'h11);
    queue_transfer(1'b1, 16'h6000, 32'd7);
    queue_transfer(1'b1, REG_COMMIT, 32'd1);
    queue_transfer(1'b0, REG_COMMIT);
    queue_transfer(1'b0, 16'h1000);
    queue_transfer(1'b0, 16'h1080);
    queue_reads(20);
    run_transfers();
    $display("register map: %0d transfers checked, %0d passed, %0d failed so far",
             transfers_checked, passed, failed);

    // Reset with a histogram read and a source read right after it
    queue_transfer(1'b0, rate_addr(HALF_ROWS));
    queue_transfer(1'b0, source_addr(1));
    rst_n = 1'b0;
    reads.delete();
    run(3);
    rst_n = 1'b1;
    run_transfers();
    queue_transfer(1'b1, REG_MON_CTRL, 32'h1);
    queue_reads(100);
    run_transfers();
    apb_mode = 1'b0;
    run(RESULT_DELAY + 1);
    $display("register block reset: %0d transfers checked, %0d passed, %0d failed so far",
             transfers_checked, passed, failed);

    // Traffic stops, then every bin once more
    cluster_percent = 0;
    read_percent = 0;
    run(50);
    read_all("quiet");

    // Counts past the narrow width must have been read, or the wrap went untested
    $display("counter wrap: %0d reads of counts past %0d bits", wrapped_reads, NARROW_W);
    check(wrapped_reads > 0, "no read of a count past the narrow counter width");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_tct_hist: %0d checks failed", failed);
    end
    $finish;
  end

  initial begin
    #2_000_000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tct_hist: timed out");
  end

endmodule

// Register block

module tct_csr
  import tct_pkg::*;
#(
    localparam int STRB_W = APB_DATA_W / 8
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic   [ APB_ADDR_W-1:0] i_paddr,
    input  logic   [ APB_DATA_W-1:0] i_pwdata,
    input  logic   [     STRB_W-1:0] i_pstrb,
    input  logic   [            2:0] i_pprot,
    output logic   [ APB_DATA_W-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,
    output logic                     o_irq,
    input  frame_t                   i_frame,
    input  logic                     i_phase,
    input  logic                     i_rel_valid,
    input  frame_t                   i_rel_frame,
    input  frame_t                   i_rel_next,
    input  logic                     i_synced,
    input  frame_t                   i_sync_frame,
    input  logic                     i_sync_mismatch,
    input  logic   [  NUM_LINKS-1:0] i_link_locked,
    input  logic   [ APB_DATA_W-1:0] i_tbl_rdata,
    input  logic   [ APB_DATA_W-1:0] i_mon_rdata,
    input  logic                     i_evt_align_err,
    input  logic                     i_evt_overflow,
    input  logic                     i_evt_late,
    input  logic                     i_evt_l1a_drop,
    input  logic                     i_evt_trunc,
    input  logic                     i_src_valid,
    input  logic   [NUM_SOURCES-1:0] i_src,
    output cfg_t                     o_cfg,
    output logic                     o_commit_pending,
    output frame_t                   o_commit_frame,
    output logic                     o_out_enable,
    output logic                     o_tbl_we,
    output logic   [TBL_INDEX_W-1:0] o_tbl_addr,
    output logic   [ APB_DATA_W-1:0] o_tbl_wdata,
    output logic   [TBL_INDEX_W-1:0] o_tbl_raddr,
    output logic                     o_mon_snapshot,
    output logic                     o_mon_clear,
    output logic   [ APB_ADDR_W-1:0] o_mon_addr,
    output logic                     o_mon_read
);

  // Register values
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5443_5450;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    8'(NUM_LINKS), 4'(NUM_PAIRS), 4'(NUM_SINGLES), 8'(ROWS), 8'(COLS)
  };
  localparam int HOLD_W = $clog2(COMMIT_HOLD);

  // A histogram read waits for the RAM row and then for the sum of its word and pending count
  localparam int HIST_WAITS = RAM_READ_LATENCY;

  // A readout counter read waits for the unit to register the address before its read register
  localparam int READOUT_WAITS = 1;
  localparam int WAIT_W = $clog2(HIST_WAITS + 1);
  localparam cfg_t CFG_RESET = cfg_reset();
  localparam cfg_run_t CFG_RUN_RESET = CFG_RESET.run;

  // Fields of a hodoscope range entry
  localparam int RANGE_XMIN_LSB = 0;
  localparam int RANGE_XMAX_LSB = 8;

  // Interrupt bits
  localparam int IRQ_W = 8;
  localparam int IRQ_COMMIT_DONE = 0;
  localparam int IRQ_COMMIT_REFUSED = 1;
  localparam int IRQ_SYNC_MISMATCH = 2;
  localparam int IRQ_ALIGN_ERR = 3;
  localparam int IRQ_OVERFLOW = 4;
  localparam int IRQ_LATE = 5;
  localparam int IRQ_L1A_DROP = 6;
  localparam int IRQ_TRUNC = 7;

  // Register fields
  localparam int CTRL_TRIG_OUT_EN = 0;
  localparam int COMMIT_REQUEST = 0;
  localparam int MON_CTRL_SNAPSHOT = 0;
  localparam int MON_CTRL_CLEAR = 1;
  localparam int STATUS_PAD = APB_DATA_W - FRAME_W - 2;

  // Address blocks
  localparam int WORD_SHIFT = 2;
  localparam int LOCK_SLOTS = 16;
  localparam int LOCK_SHIFT = $clog2(LOCK_SLOTS) + WORD_SHIFT;
  localparam int LOCK_WORDS = (NUM_LINKS + APB_DATA_W - 1) / APB_DATA_W;
  localparam int LINK_COUNT_SHIFT = $clog2(MON_LINK_STRIDE);
  localparam int TABLE_SHIFT = TBL_INDEX_W + WORD_SHIFT;
  localparam logic [APB_ADDR_W-1:0] MON_TRIG_END = MON_TRIG_BASE + 16'h0100;
  localparam logic [APB_ADDR_W-1:0] MON_TRIG_LATE = MON_TRIG_BASE + 16'h0100;
  localparam logic [APB_ADDR_W-1:0] MON_TRIG_SENT = MON_TRIG_BASE + 16'h0104;
  localparam int MON_UNIT_WORDS = 3;
  localparam int LINK_COUNT_WORDS = NUM_LINK_COUNTERS;

  typedef enum logic [3:0] {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO,
    ACCESS_SHADOW,
    ACCESS_TABLE,
    ACCESS_MONITOR,
    ACCESS_HIST
  } access_e;

  // Match a counter address of any unit
  function automatic logic monitor_hit(input logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] link_offset;
    logic [APB_ADDR_W-1:0] link_id;
    logic [APB_ADDR_W-1:0] word_id;
    logic                  hit;
    link_offset = addr - MON_LINK_BASE;
    link_id = link_offset >> LINK_COUNT_SHIFT;
    word_id = APB_ADDR_W'(link_offset[LINK_COUNT_SHIFT-1:WORD_SHIFT]);
    hit = addr >= MON_LINK_BASE && link_id < APB_ADDR_W'(NUM_LINKS)
        && word_id < APB_ADDR_W'(LINK_COUNT_WORDS);
    hit = hit || (addr >= MON_TRIG_BASE && addr < MON_TRIG_END);
    hit = hit || addr == MON_TRIG_LATE || addr == MON_TRIG_SENT;
    for (int k = 0; k < MON_UNIT_WORDS; k++) begin
      hit = hit || addr == MON_COMPACT_BASE + APB_ADDR_W'(4 * k);
      hit = hit || addr == MON_READOUT_BASE + APB_ADDR_W'(4 * k);
      hit = hit || addr == MON_TIMEBASE_BASE + APB_ADDR_W'(4 * k);
    end
    return hit;
  endfunction

  function automatic logic readout_hit(input logic [APB_ADDR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < MON_UNIT_WORDS; k++) begin
      hit = hit || addr == MON_READOUT_BASE + APB_ADDR_W'(4 * k);
    end
    return hit;
  endfunction

  // Match an entry of the table window
  function automatic logic table_range(input logic [TBL_INDEX_W-1:0] entry,
                                       input logic [TBL_INDEX_W-1:0] base,
                                       input logic [TBL_INDEX_W:0] size);
    return entry >= base && {1'b0, entry} < {1'b0, base} + size;
  endfunction

  function automatic logic table_hit(input logic [TBL_INDEX_W-1:0] entry);
    logic hit;
    hit = table_range(entry, TBL_CAL_BASE, (TBL_INDEX_W + 1)'(NUM_CAL_ENTRIES));
    hit = hit || table_range(entry, TBL_GEO_COL_BASE, (TBL_INDEX_W + 1)'(COLS));
    hit = hit || table_range(entry, TBL_GEO_ROW_BASE, (TBL_INDEX_W + 1)'(ROWS));
    hit = hit ||
        table_range(entry, TBL_HODO_MATCH_BASE, (TBL_INDEX_W + 1)'(TBL_HODO_MATCH_ENTRIES));
    hit = hit ||
        table_range(entry, TBL_HODO_RANGE_BASE, (TBL_INDEX_W + 1)'(TBL_HODO_RANGE_ENTRIES));
    return hit;
  endfunction

  // Keep the bits that a table entry holds, for a read of the entry just written
  function automatic logic [APB_DATA_W-1:0] table_read_mask(input logic [TBL_INDEX_W-1:0] entry);
    logic [APB_DATA_W-1:0] mask;
    if (entry >= TBL_HODO_RANGE_BASE) begin
      mask = '0;
      mask[RANGE_XMIN_LSB+:COL_W] = '1;
      mask[RANGE_XMAX_LSB+:COL_W] = '1;
    end else if (entry >= TBL_HODO_MATCH_BASE) begin
      mask = APB_DATA_W'({TILES{1'b1}});
    end else if (entry >= TBL_GEO_COL_BASE) begin
      mask = APB_DATA_W'({GEO_W{1'b1}});
    end else begin
      mask = '1;
    end
    return mask;
  endfunction

  // Match a histogram bin
  function automatic logic hist_hit(input logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] rate_offset;
    logic [APB_ADDR_W-1:0] energy_offset;
    rate_offset   = addr - MON_HIST_RATE_BASE;
    energy_offset = addr - MON_HIST_ENERGY_BASE;
    return (addr >= MON_HIST_RATE_BASE && (rate_offset >> WORD_SHIFT) < APB_ADDR_W'(NUM_XTALS))
        || (addr >= MON_HIST_ENERGY_BASE
        && (energy_offset >> WORD_SHIFT) < APB_ADDR_W'(HIST_BINS));
  endfunction

  logic                                       setup;
  access_e                                    setup_kind;
  logic     [ APB_DATA_W-1:0]                 setup_rdata;
  logic                                       setup_error;
  logic                                       setup_guarded;
  logic                                       setup_bypass;
  logic     [TBL_INDEX_W-1:0]                 setup_entry;
  logic                                       setup_table;
  logic                                       setup_shadow_hit;
  logic     [ APB_DATA_W-1:0]                 setup_shadow_data;
  logic     [ LOCK_SLOTS-1:0][APB_DATA_W-1:0] locked_words;

  logic                                       access_r;
  logic                                       access_done;
  logic     [     WAIT_W-1:0]                 wait_count_r;
  logic                                       waiting;
  logic                                       source_hit;
  logic     [ APB_DATA_W-1:0]                 source_data;
  logic                                       write_r;
  access_e                                    kind_r;
  logic                                       error_r;
  logic                                       guarded_r;
  logic                                       bypass_r;
  logic     [ APB_ADDR_W-1:0]                 addr_r;
  logic     [ APB_DATA_W-1:0]                 wdata_r;
  logic     [ APB_DATA_W-1:0]                 rdata_r;

  logic                                       access_error;
  logic                                       write_ok;
  logic                                       commit_request;
  logic                                       commit_refused;
  logic                                       commit_accepted;
  logic                                       run_changed;
  logic                                       commit_reached;
  logic                                       commit_done;
  logic                                       phase0;

  cfg_t                                       shadow;
  logic                                       shadow_write;
  cfg_run_t                                   active_run_r;
  cfg_run_t                                   active_run_nxt;
  logic                                       ctrl_r;
  logic                                       ctrl_nxt;
  logic                                       pending_r;
  logic                                       pending_nxt;
  logic                                       refused_r;
  logic                                       refused_nxt;
  frame_t                                     commit_frame_r;
  frame_t                                     commit_frame_nxt;
  logic                                       reached_r;
  logic                                       reached_nxt;
  logic     [     HOLD_W-1:0]                 hold_count_r;
  logic     [     HOLD_W-1:0]                 hold_count_nxt;
  logic                                       mismatch_r;
  logic                                       mismatch_nxt;
  logic     [      IRQ_W-1:0]                 irq_status_r;
  logic     [      IRQ_W-1:0]                 irq_status_nxt;
  logic     [      IRQ_W-1:0]                 irq_mask_r;
  logic     [      IRQ_W-1:0]                 irq_mask_nxt;
  logic     [      IRQ_W-1:0]                 irq_events;
  logic                                       snapshot_req_r;
  logic                                       snapshot_req_nxt;
  logic                                       clear_req_r;
  logic                                       clear_req_nxt;
  logic                                       tbl_we_r;
  logic                                       tbl_we_nxt;
  logic     [TBL_INDEX_W-1:0]                 tbl_addr_r;
  logic     [TBL_INDEX_W-1:0]                 tbl_addr_nxt;
  logic     [ APB_DATA_W-1:0]                 tbl_wdata_r;
  logic     [ APB_DATA_W-1:0]                 tbl_wdata_nxt;

  // APB4 protection is ignored
  logic                                       unused_pprot;
  assign unused_pprot = ^i_pprot;

  // Decode the setup phase. A master that started a transfer in reset is still in its access
  // phase when reset ends, so that access phase is decoded as a setup and held one cycle.
  assign setup = i_psel && (!i_penable || !access_r);
  assign locked_words = (LOCK_SLOTS * APB_DATA_W)'(i_link_locked);
  assign setup_entry = i_paddr[WORD_SHIFT+:TBL_INDEX_W];
  assign setup_table = i_paddr[APB_ADDR_W-1:TABLE_SHIFT] == REG_CAL_TABLE_BASE[APB_ADDR_W-1:TABLE_SHIFT]
      && table_hit(
      setup_entry
  );

  tct_csr_shadow u_shadow (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_read_addr (i_paddr),
      .o_read_hit  (setup_shadow_hit),
      .o_read_data (setup_shadow_data),
      .i_write     (shadow_write),
      .i_write_addr(addr_r),
      .i_write_data(wdata_r),
      .o_cfg       (shadow)
  );

  always_comb begin
    setup_kind  = ACCESS_NONE;
    setup_rdata = '0;
    case (i_paddr)
      REG_ID: begin
        setup_kind  = ACCESS_RO;
        setup_rdata = ID_VALUE;
      end
      REG_BUILD: begin
        setup_kind  = ACCESS_RO;
        setup_rdata = BUILD_VALUE;
      end
      REG_CTRL: begin
        setup_kind = ACCESS_RW;
        setup_rdata[CTRL_TRIG_OUT_EN] = ctrl_r;
      end
      REG_COMMIT: setup_kind = ACCESS_WO;
      REG_COMMIT_STATUS: begin
        setup_kind  = ACCESS_RO;
        setup_rdata = {commit_frame_r, STATUS_PAD'(0), refused_r, pending_r};
      end
      REG_FRAME: begin
        setup_kind  = ACCESS_RO;
        setup_rdata = {i_rel_next, i_frame};
      end
      REG_SYNC_STATUS: begin
        setup_kind  = ACCESS_RO;
        setup_rdata = {i_sync_frame, STATUS_PAD'(0), mismatch_r, i_synced};
      end
      REG_IRQ_STATUS: begin
        setup_kind  = ACCESS_W1C;
        setup_rdata = APB_DATA_W'(irq_status_r);
      end
      REG_IRQ_MASK: begin
        setup_kind  = ACCESS_RW;
        setup_rdata = APB_DATA_W'(irq_mask_r);
      end
      REG_MON_CTRL: setup_kind = ACCESS_WO;
      default: ;
    endcase

    if (i_paddr[APB_ADDR_W-1:LOCK_SHIFT] == REG_LINK_LOCKED[APB_ADDR_W-1:LOCK_SHIFT]
        && i_paddr[LOCK_SHIFT-1:WORD_SHIFT] < (LOCK_SHIFT - WORD_SHIFT)'(LOCK_WORDS)) begin
      setup_kind  = ACCESS_RO;
      setup_rdata = locked_words[i_paddr[LOCK_SHIFT-1:WORD_SHIFT]];
    end

    if (setup_shadow_hit) begin
      setup_kind  = ACCESS_SHADOW;
      setup_rdata = setup_shadow_data;
    end

    if (setup_table) begin
      setup_kind = ACCESS_TABLE;
    end

    if (monitor_hit(i_paddr)) begin
      setup_kind = ACCESS_MONITOR;
    end

    if (hist_hit(i_paddr)) begin
      setup_kind = ACCESS_HIST;
    end

    if (source_hit) begin
      setup_kind  = ACCESS_RO;
      setup_rdata = source_data;
    end

    if (i_paddr[WORD_SHIFT-1:0] != '0) begin
      setup_kind  = ACCESS_NONE;
      setup_rdata = '0;
    end
  end

  // Count frames by trigger source
  tct_csr_sources u_sources (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_src_valid),
      .i_sources (i_src),
      .i_snapshot(o_mon_snapshot),
      .i_clear   (o_mon_clear),
      .i_addr    (i_paddr),
      .o_hit     (source_hit),
      .o_data    (source_data)
  );

  // Classify errors that do not depend on the commit state
  always_comb begin
    setup_error = setup_kind == ACCESS_NONE;
    if (i_pwrite) begin
      setup_error = setup_error || setup_kind == ACCESS_RO || setup_kind == ACCESS_MONITOR
          || setup_kind == ACCESS_HIST;
      setup_error = setup_error || i_pstrb != '1;
    end
  end

  // Writes that must wait for the end of a commit
  assign setup_guarded = i_pwrite && (setup_kind == ACCESS_SHADOW || setup_kind == ACCESS_TABLE
                          || (i_paddr == REG_COMMIT && i_pwdata[COMMIT_REQUEST]));

  // A table write reaches the unit shadow one cycle after its access phase, so a read that follows
  // it at once would see the old entry. Take the data from the write register instead.
  assign setup_bypass = tbl_we_r && tbl_addr_r == setup_entry;

  // Register the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r <= 1'b0;
      wait_count_r <= '0;
      write_r <= 1'b0;
      kind_r <= ACCESS_NONE;
      error_r <= 1'b0;
      guarded_r <= 1'b0;
      bypass_r <= 1'b0;
      addr_r <= '0;
      wdata_r <= '0;
      rdata_r <= '0;
    end else begin
      access_r <= setup || waiting;
      if (setup && setup_kind == ACCESS_HIST && !i_pwrite) begin
        wait_count_r <= WAIT_W'(HIST_WAITS);
      end else if (setup && setup_kind == ACCESS_MONITOR && readout_hit(i_paddr) && !i_pwrite) begin
        wait_count_r <= WAIT_W'(READOUT_WAITS);
      end else if (waiting) begin
        wait_count_r <= wait_count_r - 1'b1;
      end
      if (setup) begin
        write_r <= i_pwrite;
        kind_r <= setup_kind;
        error_r <= setup_error;
        guarded_r <= setup_guarded;
        bypass_r <= setup_bypass;
        addr_r <= i_paddr;
        wdata_r <= i_pwdata;
        rdata_r <= setup_rdata;
      end
    end
  end

  // Complete the access phase
  assign waiting = wait_count_r != '0;
  assign access_done = access_r && !waiting;
  assign access_error = access_done && (error_r || (guarded_r && pending_r));
  assign write_ok = access_done && write_r && !access_error;

  always_comb begin
    o_prdata = '0;
    if (access_done && !write_r && !access_error) begin
      unique case (kind_r)
        ACCESS_MONITOR: o_prdata = i_mon_rdata;
        ACCESS_HIST: o_prdata = i_mon_rdata;
        ACCESS_TABLE: o_prdata = bypass_r ? tbl_wdata_r & table_read_mask(tbl_addr_r) : i_tbl_rdata;
        default: o_prdata = rdata_r;
      endcase
    end
  end

  // Ready comes from registers, so no transfer completes in reset or before its setup has been
  // decoded.
  assign o_pready = i_rst_n && access_done;
  assign o_pslverr = access_error;

  // Decide a commit request
  assign commit_request = write_ok && addr_r == REG_COMMIT && wdata_r[COMMIT_REQUEST];
  assign run_changed = shadow.run != active_run_r;
  assign commit_refused = commit_request && ((ctrl_r && run_changed) || !i_synced);
  assign commit_accepted = commit_request && !commit_refused;

  // Track the commit frame. Compare by distance so that releases skipped by a lower ALIGN_DELAY
  // still end the commit.
  assign commit_reached = pending_r && i_rel_valid && frame_reached(i_rel_frame, commit_frame_r);
  assign commit_done = pending_r && reached_r && i_rel_valid
      && (hold_count_r == HOLD_W'(COMMIT_HOLD - 1));

  always_comb begin
    pending_nxt = pending_r;
    refused_nxt = refused_r;
    commit_frame_nxt = commit_frame_r;
    reached_nxt = reached_r;
    hold_count_nxt = hold_count_r;
    active_run_nxt = active_run_r;

    // Count releases from the first one at or after C, so that a lowered ALIGN_DELAY that jumps
    // past C + 32 still leaves every unit its own processing of frame C before PENDING clears
    if (commit_reached) begin
      active_run_nxt = shadow.run;
      if (reached_r) begin
        hold_count_nxt = hold_count_r + 1'b1;
      end
      reached_nxt = 1'b1;
    end

    if (commit_done) begin
      pending_nxt = 1'b0;
    end

    if (commit_refused) begin
      refused_nxt = 1'b1;
    end

    if (commit_accepted) begin
      pending_nxt = 1'b1;
      refused_nxt = 1'b0;
      commit_frame_nxt = i_rel_next + FRAME_W'(COMMIT_LEAD);
      reached_nxt = 1'b0;
      hold_count_nxt = '0;
    end
  end

  // Update the plain registers
  assign shadow_write = write_ok && kind_r == ACCESS_SHADOW;

  always_comb begin
    ctrl_nxt = ctrl_r;
    irq_mask_nxt = irq_mask_r;
    tbl_we_nxt = 1'b0;
    tbl_addr_nxt = tbl_addr_r;
    tbl_wdata_nxt = tbl_wdata_r;

    if (write_ok && addr_r == REG_CTRL) begin
      ctrl_nxt = wdata_r[CTRL_TRIG_OUT_EN];
    end

    if (write_ok && addr_r == REG_IRQ_MASK) begin
      irq_mask_nxt = wdata_r[IRQ_W-1:0];
    end

    if (write_ok && kind_r == ACCESS_TABLE) begin
      tbl_we_nxt = 1'b1;
      tbl_addr_nxt = addr_r[WORD_SHIFT+:TBL_INDEX_W];
      tbl_wdata_nxt = wdata_r;
    end
  end

  // Collect interrupt events
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_COMMIT_DONE] = commit_done;
    irq_events[IRQ_COMMIT_REFUSED] = commit_refused;
    irq_events[IRQ_SYNC_MISMATCH] = i_sync_mismatch;
    irq_events[IRQ_ALIGN_ERR] = i_evt_align_err;
    irq_events[IRQ_OVERFLOW] = i_evt_overflow;
    irq_events[IRQ_LATE] = i_evt_late;
    irq_events[IRQ_L1A_DROP] = i_evt_l1a_drop;
    irq_events[IRQ_TRUNC] = i_evt_trunc;

    irq_status_nxt = irq_status_r;
    if (write_ok && addr_r == REG_IRQ_STATUS) begin
      irq_status_nxt = irq_status_r & ~wdata_r[IRQ_W-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_events;

    mismatch_nxt   = mismatch_r || i_sync_mismatch;
  end

  // Hold monitor requests until the next phase 0
  assign phase0 = !i_phase;

  always_comb begin
    snapshot_req_nxt = snapshot_req_r && !phase0;
    clear_req_nxt = clear_req_r && !phase0;
    if (write_ok && addr_r == REG_MON_CTRL) begin
      snapshot_req_nxt = snapshot_req_nxt || wdata_r[MON_CTRL_SNAPSHOT];
      clear_req_nxt = clear_req_nxt || wdata_r[MON_CTRL_CLEAR];
    end
  end

  // State registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_run_r <= CFG_RUN_RESET;
      ctrl_r <= 1'b0;
      pending_r <= 1'b0;
      refused_r <= 1'b0;
      commit_frame_r <= '0;
      reached_r <= 1'b0;
      hold_count_r <= '0;
      mismatch_r <= 1'b0;
      irq_status_r <= '0;
      irq_mask_r <= '0;
      snapshot_req_r <= 1'b0;
      clear_req_r <= 1'b0;
      tbl_we_r <= 1'b0;
      tbl_addr_r <= '0;
      tbl_wdata_r <= '0;
    end else begin
      active_run_r <= active_run_nxt;
      ctrl_r <= ctrl_nxt;
      pending_r <= pending_nxt;
      refused_r <= refused_nxt;
      commit_frame_r <= commit_frame_nxt;
      reached_r <= reached_nxt;
      hold_count_r <= hold_count_nxt;
      mismatch_r <= mismatch_nxt;
      irq_status_r <= irq_status_nxt;
      irq_mask_r <= irq_mask_nxt;
      snapshot_req_r <= snapshot_req_nxt;
      clear_req_r <= clear_req_nxt;
      tbl_we_r <= tbl_we_nxt;
      tbl_addr_r <= tbl_addr_nxt;
      tbl_wdata_r <= tbl_wdata_nxt;
    end
  end

  // Outputs
  assign o_irq = |(irq_status_r & irq_mask_r);
  assign o_cfg = shadow;
  assign o_commit_pending = pending_r;
  assign o_commit_frame = commit_frame_r;
  assign o_out_enable = ctrl_r;
  assign o_tbl_we = tbl_we_r;
  assign o_tbl_addr = tbl_addr_r;
  assign o_tbl_wdata = tbl_wdata_r;
  assign o_tbl_raddr = setup_table ? setup_entry : '0;
  assign o_mon_snapshot = snapshot_req_r && phase0;
  assign o_mon_clear = clear_req_r && phase0;
  assign o_mon_addr = i_paddr;
  assign o_mon_read = i_rst_n && setup && !i_pwrite;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // APB protocol
  a_setup_then_access :
  assert property (i_psel && !i_penable |=> i_psel && i_penable);

  a_access_after_setup :
  assert property (i_penable && access_r |-> i_psel && ($past(setup) || $past(waiting)));

  a_address_stable :
  assert property (setup |=> $stable(i_paddr) && $stable(i_pwrite));

  a_write_data_stable :
  assert property (setup && i_pwrite |=> $stable(i_pwdata) && $stable(i_pstrb));

  a_ready_in_access :
  assert property (i_psel && i_penable && access_r && !waiting |-> o_pready);

  a_no_setup_waiting :
  assert property (waiting |-> !setup);

  a_wait_steps :
  assert property (waiting |=> wait_count_r == $past(wait_count_r) - 1'b1);

  a_wait_read :
  assert property (waiting |-> access_r && !write_r && (kind_r == ACCESS_HIST || (kind_r ==
      ACCESS_MONITOR && readout_hit(
      addr_r
  ))));

  a_access_tracked :
  assert property (access_r |-> i_psel && i_penable);

  // Only an access phase held over from reset goes without its setup
  a_access_untracked :
  assert property (i_psel && i_penable && !access_r |-> $past(!i_rst_n));

  a_error_in_access :
  assert property (o_pslverr |-> i_psel && i_penable);

  // Commit state
  a_shadow_stable :
  assert property (o_commit_pending |=> $stable(o_cfg));

  a_commit_frame_stable :
  assert property (o_commit_pending |=> !o_commit_pending || $stable(o_commit_frame));

  a_no_table_write_pending :
  assert property (o_tbl_we |-> !o_commit_pending);

  a_refused_idle :
  assert property (commit_refused |-> !pending_r);

  // Monitor pulses
  a_snapshot_phase0 :
  assert property (o_mon_snapshot |-> phase0);

  a_clear_phase0 :
  assert property (o_mon_clear |-> phase0);

  a_control_known :
  assert property (!$isunknown({i_psel, i_penable, i_phase, i_rel_valid}));
`endif

endmodule

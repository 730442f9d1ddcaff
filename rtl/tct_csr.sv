// Register block

module tct_csr
  import tct_pkg::*;
#(
    localparam int TBL_ADDR_W = 11,
    localparam int STRB_W = APB_DATA_W / 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic   [APB_ADDR_W-1:0] i_paddr,
    input  logic   [APB_DATA_W-1:0] i_pwdata,
    input  logic   [    STRB_W-1:0] i_pstrb,
    input  logic   [           2:0] i_pprot,
    output logic   [APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    output logic                    o_irq,
    input  frame_t                  i_frame,
    input  logic                    i_phase,
    input  logic                    i_rel_valid,
    input  frame_t                  i_rel_frame,
    input  frame_t                  i_rel_next,
    input  logic                    i_synced,
    input  frame_t                  i_sync_frame,
    input  logic                    i_sync_mismatch,
    input  logic   [ NUM_LINKS-1:0] i_link_locked,
    input  logic   [APB_DATA_W-1:0] i_tbl_rdata,
    input  logic   [APB_DATA_W-1:0] i_mon_rdata,
    input  logic                    i_evt_align_err,
    input  logic                    i_evt_overflow,
    input  logic                    i_evt_late,
    input  logic                    i_evt_l1a_drop,
    input  logic                    i_evt_trunc,
    output cfg_t                    o_cfg,
    output logic                    o_commit_pending,
    output frame_t                  o_commit_frame,
    output logic                    o_out_enable,
    output logic                    o_tbl_we,
    output logic   [TBL_ADDR_W-1:0] o_tbl_addr,
    output logic   [APB_DATA_W-1:0] o_tbl_wdata,
    output logic   [TBL_ADDR_W-1:0] o_tbl_raddr,
    output logic                    o_mon_snapshot,
    output logic                    o_mon_clear,
    output logic   [APB_ADDR_W-1:0] o_mon_addr
);

  // Register values
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5443_5450;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    8'(NUM_LINKS), 4'(NUM_PAIRS), 4'(NUM_SINGLES), 8'(ROWS), 8'(COLS)
  };
  localparam int ALIGN_DELAY_RESET = 48;
  localparam int LATENCY_RESET = 256;
  localparam int NSAMPLES_RESET = 1;
  localparam int SEED_THRESHOLD_RESET = 100;
  localparam int HIT_WINDOW_RESET = 4;
  localparam int BEFORE_RESET = 2;
  localparam int AFTER_RESET = 2;
  localparam int WORD_LIMIT_RESET = 4095;
  localparam int HOLD_W = $clog2(COMMIT_HOLD);
  localparam int XMIN_RESET = -32;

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
  localparam int SINGLE_CTRL_W = 7;
  localparam int STATUS_PAD = APB_DATA_W - FRAME_W - 2;

  // Address blocks
  localparam int WORD_SHIFT = 2;
  localparam int LOCK_SLOTS = 16;
  localparam int LOCK_SHIFT = $clog2(LOCK_SLOTS) + WORD_SHIFT;
  localparam int LOCK_WORDS = (NUM_LINKS + APB_DATA_W - 1) / APB_DATA_W;
  localparam int SINGLE_SHIFT = $clog2(SINGLE_STRIDE);
  localparam int SINGLE_BLOCK_W = APB_ADDR_W - SINGLE_SHIFT;
  localparam int TRIG_SHIFT = $clog2(TRIG_BITS) + WORD_SHIFT;
  localparam int LINK_COUNT_SHIFT = $clog2(MON_LINK_STRIDE);
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_CTRL_OFFSET = 'h00;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_EMIN_OFFSET = 'h04;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_EMAX_OFFSET = 'h08;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_NMIN_OFFSET = 'h0C;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_XMIN_OFFSET = 'h10;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_PDE0_OFFSET = 'h14;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_PDE1_OFFSET = 'h18;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_PDE2_OFFSET = 'h1C;
  localparam logic [SINGLE_SHIFT-1:0] SINGLE_PDE3_OFFSET = 'h20;
  localparam logic [APB_ADDR_W-1:0] MON_TRIG_END = MON_TRIG_BASE + 16'h0100;
  localparam logic [APB_ADDR_W-1:0] MON_TRIG_LATE = MON_TRIG_BASE + 16'h0100;
  localparam logic [APB_ADDR_W-1:0] MON_TRIG_SENT = MON_TRIG_BASE + 16'h0104;
  localparam int MON_UNIT_WORDS = 3;
  localparam int LINK_COUNT_WORDS = NUM_LINK_COUNTERS;

  typedef enum logic [2:0] {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO,
    ACCESS_SHADOW,
    ACCESS_TABLE,
    ACCESS_MONITOR
  } access_e;

  typedef struct packed {
    logic                  hit;
    logic [APB_DATA_W-1:0] data;
  } lookup_t;

  // Build the reset configuration
  function automatic cfg_t reset_config();
    cfg_t cfg;
    cfg = '0;
    cfg.run.align_delay = ALIGN_W'(ALIGN_DELAY_RESET);
    cfg.run.latency = LATENCY_W'(LATENCY_RESET);
    cfg.cluster.nsamples = NSAMP_W'(NSAMPLES_RESET);
    cfg.cluster.seed_threshold = E_W'(SEED_THRESHOLD_RESET);
    cfg.cluster.hit_window = K_W'(HIT_WINDOW_RESET);
    cfg.readout.before_frames = WINDOW_W'(BEFORE_RESET);
    cfg.readout.after_frames = WINDOW_W'(AFTER_RESET);
    cfg.readout.word_limit = WORD_LIMIT_W'(WORD_LIMIT_RESET);
    for (int i = 0; i < NUM_SINGLES; i++) begin
      cfg.single[i].emax = '1;
      cfg.single[i].xmin = COL_W'(XMIN_RESET);
    end
    for (int b = 0; b < TRIG_BITS; b++) begin
      cfg.trig.map[b] = SRC_W'(SRC_NONE);
    end
    return cfg;
  endfunction

  localparam cfg_t CFG_RESET = reset_config();

  // Upper address bits of a singles block
  function automatic logic [SINGLE_BLOCK_W-1:0] single_block(input int instance_id);
    return SINGLE_BLOCK_W'((int'(REG_SINGLE_BASE) + instance_id * SINGLE_STRIDE) >> SINGLE_SHIFT);
  endfunction

  // Read a shadow register
  function automatic lookup_t shadow_read(input cfg_t cfg, input logic [APB_ADDR_W-1:0] addr);
    lookup_t result;
    result.hit  = 1'b1;
    result.data = '0;
    case (addr)
      REG_ALIGN_DELAY: result.data = APB_DATA_W'(cfg.run.align_delay);
      REG_LATENCY: result.data = APB_DATA_W'(cfg.run.latency);
      REG_NSAMPLES: result.data = APB_DATA_W'(cfg.cluster.nsamples);
      REG_SEED_THRESHOLD: result.data = APB_DATA_W'(cfg.cluster.seed_threshold);
      REG_HIT_WINDOW: result.data = APB_DATA_W'(cfg.cluster.hit_window);
      REG_RO_BEFORE: result.data = APB_DATA_W'(cfg.readout.before_frames);
      REG_RO_AFTER: result.data = APB_DATA_W'(cfg.readout.after_frames);
      REG_RO_WORD_LIMIT: result.data = APB_DATA_W'(cfg.readout.word_limit);
      default: result.hit = 1'b0;
    endcase

    for (int i = 0; i < NUM_SINGLES; i++) begin
      if (addr[APB_ADDR_W-1:SINGLE_SHIFT] == single_block(i)) begin
        result.hit = 1'b1;
        case (addr[SINGLE_SHIFT-1:0])
          SINGLE_CTRL_OFFSET: begin
            result.data = APB_DATA_W'({
              cfg.single[i].l1l2x_enable,
              cfg.single[i].l1l2_enable,
              cfg.single[i].l2_enable,
              cfg.single[i].l1_enable,
              cfg.single[i].pde_enable,
              cfg.single[i].xmin_enable,
              cfg.single[i].enable
            });
          end
          SINGLE_EMIN_OFFSET: result.data = APB_DATA_W'(cfg.single[i].emin);
          SINGLE_EMAX_OFFSET: result.data = APB_DATA_W'(cfg.single[i].emax);
          SINGLE_NMIN_OFFSET: result.data = APB_DATA_W'(cfg.single[i].nmin);
          SINGLE_XMIN_OFFSET: result.data = APB_DATA_W'(unsigned'(cfg.single[i].xmin));
          SINGLE_PDE0_OFFSET: result.data = cfg.single[i].pde[0];
          SINGLE_PDE1_OFFSET: result.data = cfg.single[i].pde[1];
          SINGLE_PDE2_OFFSET: result.data = cfg.single[i].pde[2];
          SINGLE_PDE3_OFFSET: result.data = cfg.single[i].pde[3];
          default: result.hit = 1'b0;
        endcase
      end
    end

    if (addr[APB_ADDR_W-1:TRIG_SHIFT] == REG_TRIG_MAP_BASE[APB_ADDR_W-1:TRIG_SHIFT]) begin
      result.hit  = 1'b1;
      result.data = APB_DATA_W'(cfg.trig.map[addr[TRIG_SHIFT-1:WORD_SHIFT]]);
    end

    if (addr[APB_ADDR_W-1:TRIG_SHIFT] == REG_PRESCALE_BASE[APB_ADDR_W-1:TRIG_SHIFT]) begin
      result.hit  = 1'b1;
      result.data = APB_DATA_W'(cfg.trig.prescale[addr[TRIG_SHIFT-1:WORD_SHIFT]]);
    end
    return result;
  endfunction

  // Write a shadow register
  function automatic cfg_t shadow_write(input cfg_t cfg, input logic [APB_ADDR_W-1:0] addr,
                                        input logic [APB_DATA_W-1:0] data);
    cfg_t result;
    result = cfg;
    case (addr)
      REG_ALIGN_DELAY: result.run.align_delay = data[ALIGN_W-1:0];
      REG_LATENCY: result.run.latency = data[LATENCY_W-1:0];
      REG_NSAMPLES: result.cluster.nsamples = data[NSAMP_W-1:0];
      REG_SEED_THRESHOLD: result.cluster.seed_threshold = data[E_W-1:0];
      REG_HIT_WINDOW: result.cluster.hit_window = data[K_W-1:0];
      REG_RO_BEFORE: result.readout.before_frames = data[WINDOW_W-1:0];
      REG_RO_AFTER: result.readout.after_frames = data[WINDOW_W-1:0];
      REG_RO_WORD_LIMIT: result.readout.word_limit = data[WORD_LIMIT_W-1:0];
      default: ;
    endcase

    for (int i = 0; i < NUM_SINGLES; i++) begin
      if (addr[APB_ADDR_W-1:SINGLE_SHIFT] == single_block(i)) begin
        case (addr[SINGLE_SHIFT-1:0])
          SINGLE_CTRL_OFFSET: begin
            {result.single[i].l1l2x_enable,
             result.single[i].l1l2_enable,
             result.single[i].l2_enable,
             result.single[i].l1_enable,
             result.single[i].pde_enable,
             result.single[i].xmin_enable,
             result.single[i].enable} = data[SINGLE_CTRL_W-1:0];
          end
          SINGLE_EMIN_OFFSET: result.single[i].emin = data[SUM_W-1:0];
          SINGLE_EMAX_OFFSET: result.single[i].emax = data[SUM_W-1:0];
          SINGLE_NMIN_OFFSET: result.single[i].nmin = data[NHIT_W-1:0];
          SINGLE_XMIN_OFFSET: result.single[i].xmin = signed'(data[COL_W-1:0]);
          SINGLE_PDE0_OFFSET: result.single[i].pde[0] = data;
          SINGLE_PDE1_OFFSET: result.single[i].pde[1] = data;
          SINGLE_PDE2_OFFSET: result.single[i].pde[2] = data;
          SINGLE_PDE3_OFFSET: result.single[i].pde[3] = data;
          default: ;
        endcase
      end
    end

    if (addr[APB_ADDR_W-1:TRIG_SHIFT] == REG_TRIG_MAP_BASE[APB_ADDR_W-1:TRIG_SHIFT]) begin
      result.trig.map[addr[TRIG_SHIFT-1:WORD_SHIFT]] = data[SRC_W-1:0];
    end

    if (addr[APB_ADDR_W-1:TRIG_SHIFT] == REG_PRESCALE_BASE[APB_ADDR_W-1:TRIG_SHIFT]) begin
      result.trig.prescale[addr[TRIG_SHIFT-1:WORD_SHIFT]] = data[PRESCALE_W-1:0];
    end
    return result;
  endfunction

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

  // Match a calibration entry
  function automatic logic table_hit(input logic [APB_ADDR_W-1:0] addr);
    logic [APB_ADDR_W-1:0] offset;
    offset = addr - REG_CAL_TABLE_BASE;
    return addr >= REG_CAL_TABLE_BASE && (offset >> WORD_SHIFT) < APB_ADDR_W'(NUM_CAL_ENTRIES);
  endfunction

  function automatic logic [TBL_ADDR_W-1:0] table_index(input logic [APB_ADDR_W-1:0] addr);
    return TBL_ADDR_W'((addr - REG_CAL_TABLE_BASE) >> WORD_SHIFT);
  endfunction

  // Frame a has reached frame b, modulo the frame counter
  function automatic logic frame_reached(input frame_t a, input frame_t b);
    frame_t difference;
    difference = a - b;
    return !difference[FRAME_W-1];
  endfunction

  logic                                      setup;
  access_e                                   setup_kind;
  logic     [APB_DATA_W-1:0]                 setup_rdata;
  logic                                      setup_error;
  logic                                      setup_guarded;
  logic                                      setup_bypass;
  lookup_t                                   setup_shadow;
  logic     [LOCK_SLOTS-1:0][APB_DATA_W-1:0] locked_words;

  logic                                      access_r;
  logic                                      write_r;
  access_e                                   kind_r;
  logic                                      error_r;
  logic                                      guarded_r;
  logic                                      bypass_r;
  logic     [APB_ADDR_W-1:0]                 addr_r;
  logic     [APB_DATA_W-1:0]                 wdata_r;
  logic     [APB_DATA_W-1:0]                 rdata_r;

  logic                                      access_error;
  logic                                      write_ok;
  logic                                      commit_request;
  logic                                      commit_refused;
  logic                                      commit_accepted;
  logic                                      run_changed;
  logic                                      commit_reached;
  logic                                      commit_done;
  logic                                      phase0;

  cfg_t                                      shadow_r;
  cfg_t                                      shadow_nxt;
  cfg_run_t                                  active_run_r;
  cfg_run_t                                  active_run_nxt;
  logic                                      ctrl_r;
  logic                                      ctrl_nxt;
  logic                                      pending_r;
  logic                                      pending_nxt;
  logic                                      refused_r;
  logic                                      refused_nxt;
  frame_t                                    commit_frame_r;
  frame_t                                    commit_frame_nxt;
  logic                                      reached_r;
  logic                                      reached_nxt;
  logic     [    HOLD_W-1:0]                 hold_count_r;
  logic     [    HOLD_W-1:0]                 hold_count_nxt;
  logic                                      mismatch_r;
  logic                                      mismatch_nxt;
  logic     [     IRQ_W-1:0]                 irq_status_r;
  logic     [     IRQ_W-1:0]                 irq_status_nxt;
  logic     [     IRQ_W-1:0]                 irq_mask_r;
  logic     [     IRQ_W-1:0]                 irq_mask_nxt;
  logic     [     IRQ_W-1:0]                 irq_events;
  logic                                      snapshot_req_r;
  logic                                      snapshot_req_nxt;
  logic                                      clear_req_r;
  logic                                      clear_req_nxt;
  logic                                      tbl_we_r;
  logic                                      tbl_we_nxt;
  logic     [TBL_ADDR_W-1:0]                 tbl_addr_r;
  logic     [TBL_ADDR_W-1:0]                 tbl_addr_nxt;
  logic     [APB_DATA_W-1:0]                 tbl_wdata_r;
  logic     [APB_DATA_W-1:0]                 tbl_wdata_nxt;

  // APB4 protection is ignored
  logic                                      unused_pprot;
  assign unused_pprot = ^i_pprot;

  // Decode the setup phase
  assign setup = i_psel && !i_penable;
  assign locked_words = (LOCK_SLOTS * APB_DATA_W)'(i_link_locked);
  assign setup_shadow = shadow_read(shadow_r, i_paddr);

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

    if (setup_shadow.hit) begin
      setup_kind  = ACCESS_SHADOW;
      setup_rdata = setup_shadow.data;
    end

    if (table_hit(i_paddr)) begin
      setup_kind = ACCESS_TABLE;
    end

    if (monitor_hit(i_paddr)) begin
      setup_kind = ACCESS_MONITOR;
    end

    if (i_paddr[WORD_SHIFT-1:0] != '0) begin
      setup_kind  = ACCESS_NONE;
      setup_rdata = '0;
    end
  end

  // Classify errors that do not depend on the commit state
  always_comb begin
    setup_error = setup_kind == ACCESS_NONE;
    if (i_pwrite) begin
      setup_error = setup_error || setup_kind == ACCESS_RO || setup_kind == ACCESS_MONITOR;
      setup_error = setup_error || i_pstrb != '1;
    end
  end

  // Writes that must wait for the end of a commit
  assign setup_guarded = i_pwrite && (setup_kind == ACCESS_SHADOW || setup_kind == ACCESS_TABLE
                          || (i_paddr == REG_COMMIT && i_pwdata[COMMIT_REQUEST]));

  // A table write reaches the unit shadow one cycle after its access phase, so a read that follows
  // it at once would see the old entry. Take the data from the write register instead.
  assign setup_bypass = tbl_we_r && tbl_addr_r == table_index(i_paddr);

  // Register the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r <= 1'b0;
      write_r <= 1'b0;
      kind_r <= ACCESS_NONE;
      error_r <= 1'b0;
      guarded_r <= 1'b0;
      bypass_r <= 1'b0;
      addr_r <= '0;
      wdata_r <= '0;
      rdata_r <= '0;
    end else begin
      access_r <= setup;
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
  assign access_error = access_r && (error_r || (guarded_r && pending_r));
  assign write_ok = access_r && write_r && !access_error;

  always_comb begin
    o_prdata = '0;
    if (access_r && !write_r && !access_error) begin
      unique case (kind_r)
        ACCESS_MONITOR: o_prdata = i_mon_rdata;
        ACCESS_TABLE: o_prdata = bypass_r ? tbl_wdata_r : i_tbl_rdata;
        default: o_prdata = rdata_r;
      endcase
    end
  end

  // Ready follows reset directly, so no transfer completes in reset and one can complete in the
  // first cycle after it.
  assign o_pready = i_rst_n;
  assign o_pslverr = access_error;

  // Decide a commit request
  assign commit_request = write_ok && addr_r == REG_COMMIT && wdata_r[COMMIT_REQUEST];
  assign run_changed = shadow_r.run != active_run_r;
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
      active_run_nxt = shadow_r.run;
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
  always_comb begin
    ctrl_nxt = ctrl_r;
    irq_mask_nxt = irq_mask_r;
    shadow_nxt = shadow_r;
    tbl_we_nxt = 1'b0;
    tbl_addr_nxt = tbl_addr_r;
    tbl_wdata_nxt = tbl_wdata_r;

    if (write_ok && addr_r == REG_CTRL) begin
      ctrl_nxt = wdata_r[CTRL_TRIG_OUT_EN];
    end

    if (write_ok && addr_r == REG_IRQ_MASK) begin
      irq_mask_nxt = wdata_r[IRQ_W-1:0];
    end

    if (write_ok && kind_r == ACCESS_SHADOW) begin
      shadow_nxt = shadow_write(shadow_r, addr_r, wdata_r);
    end

    if (write_ok && kind_r == ACCESS_TABLE) begin
      tbl_we_nxt = 1'b1;
      tbl_addr_nxt = table_index(addr_r);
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
      shadow_r <= CFG_RESET;
      active_run_r <= CFG_RESET.run;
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
      shadow_r <= shadow_nxt;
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
  assign o_cfg = shadow_r;
  assign o_commit_pending = pending_r;
  assign o_commit_frame = commit_frame_r;
  assign o_out_enable = ctrl_r;
  assign o_tbl_we = tbl_we_r;
  assign o_tbl_addr = tbl_addr_r;
  assign o_tbl_wdata = tbl_wdata_r;
  assign o_tbl_raddr = table_hit(i_paddr) ? table_index(i_paddr) : '0;
  assign o_mon_snapshot = snapshot_req_r && phase0;
  assign o_mon_clear = clear_req_r && phase0;
  assign o_mon_addr = i_paddr;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // APB protocol
  a_setup_then_access :
  assert property (i_psel && !i_penable |=> i_psel && i_penable);

  a_access_after_setup :
  assert property (i_penable |-> i_psel && $past(i_psel && !i_penable));

  a_address_stable :
  assert property (setup |=> $stable(i_paddr) && $stable(i_pwrite));

  a_write_data_stable :
  assert property (setup && i_pwrite |=> $stable(i_pwdata) && $stable(i_pstrb));

  a_ready_in_access :
  assert property (i_psel && i_penable |-> o_pready);

  a_access_tracked :
  assert property (access_r == (i_psel && i_penable));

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

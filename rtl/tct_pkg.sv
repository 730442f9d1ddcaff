// Thame-CTP shared package
package tct_pkg;

  // Build geometry
`ifdef TCT_BUILD_FORMAL
  localparam int COLS = 4;
  localparam int ROWS = 4;
  localparam int TILES = 2;
  localparam int NUM_SINGLES = 1;
  localparam int NUM_PAIRS = 1;
  localparam int LINK_BUF_DEPTH = 8;
  localparam int TRIG_RING_FRAMES = 8;
  localparam int INDEX_FRAMES = 8;
  localparam int L1A_DEPTH = 2;
  localparam int HIST_BINS = 16;
  localparam int LATENCY_MIN = 4;
  localparam int LATENCY_MAX = 8;
  localparam int ROW_WORDS = 32;
`elsif TCT_BUILD_SMALL
  localparam int COLS = 24;
  localparam int ROWS = 8;
  localparam int TILES = 5;
  localparam int NUM_SINGLES = 2;
  localparam int NUM_PAIRS = 2;
  localparam int LINK_BUF_DEPTH = 128;
  localparam int TRIG_RING_FRAMES = 1024;
  localparam int INDEX_FRAMES = 2048;
  localparam int L1A_DEPTH = 16;
  localparam int HIST_BINS = 256;
  localparam int LATENCY_MIN = 16;
  localparam int LATENCY_MAX = 1024;
  localparam int ROW_WORDS = 32;
`else
  localparam int COLS = 62;
  localparam int ROWS = 16;
  localparam int TILES = 12;
  localparam int NUM_SINGLES = 4;
  localparam int NUM_PAIRS = 4;
  localparam int LINK_BUF_DEPTH = 128;
  localparam int TRIG_RING_FRAMES = 1024;
  localparam int INDEX_FRAMES = 2048;
  localparam int L1A_DEPTH = 16;
  localparam int HIST_BINS = 256;
  localparam int LATENCY_MIN = 16;
  localparam int LATENCY_MAX = 1024;
  localparam int ROW_WORDS = 40;
`endif

  // Derived sizes
  localparam int CH_PER_LINK = 16;
  localparam int NUM_XTALS = COLS * ROWS;
  localparam int HALF_ROWS = ROWS / 2;
  localparam int HALF_COLS = COLS / 2;
  localparam int HALF_XTALS = NUM_XTALS / 2;
  localparam int NUM_XLINKS = NUM_XTALS / CH_PER_LINK;
  localparam int NUM_TILES = 4 * TILES;
  localparam int NUM_HLINKS = (NUM_TILES + CH_PER_LINK - 1) / CH_PER_LINK;
  localparam int NUM_LINKS = NUM_XLINKS + NUM_HLINKS;
  localparam int NUM_CAL_ENTRIES = NUM_LINKS * CH_PER_LINK;
  localparam int NUM_AUX = 3;
  localparam int MAX_CLUSTERS = 4;
  localparam int HISTORY_FRAMES = 9;
  localparam int K_MAX = 4;
  localparam int NUM_SOURCES = 17;
  localparam int TRIG_BITS = 32;
  localparam int MASK_LINKS_PER_WORD = 3;
  localparam int MASK_WORDS = (NUM_XLINKS + MASK_LINKS_PER_WORD - 1) / MASK_LINKS_PER_WORD;

  // Cycles from a RAM wrapper's read request to its data on o_rdata
  localparam int RAM_READ_LATENCY = 3;

  // Timing constants in frames
  localparam int EVAL_OFFSET = 4;
  localparam int WORD_READY_FRAMES = 30;
  localparam int COMMIT_LEAD = 72;
  localparam int COMMIT_HOLD = 32;
  localparam int ALIGN_DELAY_MIN = 8;
  localparam int ALIGN_DELAY_MAX = 88;
  localparam int LINK_EARLY_LIMIT = 64;
  localparam int LINK_LOST_LIMIT = 128;
  localparam int LINK_FAR_LIMIT = 128;

  // Reset synchronizer and distribution, in cycles from the pin
  localparam int RESET_SYNC_STAGES = 2;
  localparam int RESET_TREE_STAGES = 2;
  localparam int RESET_PIN_DELAY = RESET_SYNC_STAGES + RESET_TREE_STAGES;
  localparam int RESET_GROUP_LINKS = 5;
  localparam int RESET_LINK_GROUPS = (NUM_LINKS + RESET_GROUP_LINKS - 1) / RESET_GROUP_LINKS;
  localparam int RESET_HIST_BANKS = 2;

  // Link receiver pipeline, in cycles from the port to the buffer write
  localparam int LINK_WRITE_CYCLES = 10;

  // Field widths
  localparam int FRAME_W = 16;
  localparam int LFRAME_W = 8;
  localparam int KIND_W = 3;
  localparam int CH_W = 4;
  localparam int RAW_W = 16;
  localparam int E_W = 13;
  localparam int SUM_W = 17;
  localparam int LINE_W = 15;
  localparam int NHIT_W = 4;
  localparam int COL_W = 6;
  localparam int ROW_W = 4;
  localparam int XTAL_W = $clog2(NUM_XTALS);
  localparam int HALF_XTAL_W = $clog2(HALF_XTALS);
  localparam int LINK_W = $clog2(NUM_LINKS);
  localparam int PED_W = 16;
  localparam int GAIN_W = 15;
  localparam int NSAMP_W = 7;
  localparam int K_W = 3;
  localparam int SRC_W = 5;
  localparam int PRESCALE_W = 16;
  localparam int LATENCY_W = 11;
  localparam int ALIGN_W = 7;
  localparam int WINDOW_W = 5;
  localparam int WORD_LIMIT_W = 12;
  localparam int COEF_W = 32;
  localparam int TYPE_W = 9;
  localparam int RECORD_W = 64;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int COUNTER_W = 32;
  localparam int TBL_INDEX_W = 12;

  // Position widths and scales
  localparam int GEO_W = 16;
  localparam int GEO_FRAC = 4;
  localparam int SXY_W = 34;
  localparam int XY_W = 18;
  localparam int XY_FRAC = 6;
  localparam int RADIUS_W = 18;
  localparam int ANGLE_W = 16;
  localparam int ANGLE_FRAC = 8;
  localparam int RECIP_W = 22;
  localparam int RECIP_EXP_W = $clog2(SUM_W);
  localparam int POSITION_LATENCY = 26;
  localparam int SXY_LENGTH_W = $clog2(SXY_W);
  localparam int CORDIC_W = 27;
  localparam int CORDIC_MAG_W = CORDIC_W - 1;

  // Pair, hodoscope, multiplicity, calibration and histogram widths
  localparam int PAIR_SUM_W = SUM_W + 1;
  localparam int EDIST_F_W = 16;
  localparam int EDIST_F_FRAC = 8;
  localparam int TILE_SUM_W = E_W + 1;
  localparam int PERSIST_W = 3;
  localparam int HODO_LATENCY = 3;
  // Cycles from a release at the unit inputs, three cycles after T_R, to the top-half clusters of
  // frame R - EVAL_OFFSET
  localparam int CLUSTER_DELAY = 9;
  localparam int MULT_CALIB_LATENCY = 6;
  localparam int HODO_LAYERS = 2;
  localparam int MULT_WINDOW_W = 5;
  localparam int MULT_HALF_W = 7;
  localparam int MULT_TOTAL_W = 8;
  localparam int COSMIC_WINDOW_W = 9;
  localparam int PULSER_W = 32;
  localparam int HIST_SHIFT_W = 4;
  localparam int HIST_BIN_W = (HIST_BINS > 1) ? $clog2(HIST_BINS) : 1;
  localparam int RING_WORDS = INDEX_FRAMES * ROW_WORDS;

  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [E_W-1:0] energy_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [RECORD_W-1:0] record_t;

  // Reset of each unit and array, low in reset
  typedef struct packed {
    logic                         timebase;
    logic                         link_rx;
    logic [RESET_LINK_GROUPS-1:0] link_group;
    logic                         seed;
    logic                         seed_history;
    logic                         compact;
    logic                         position;
    logic                         hodo;
    logic                         single;
    logic                         pair;
    logic                         mult_calib;
    logic                         hist;
    logic [RESET_HIST_BANKS-1:0]  hist_bank;
    logic                         trig_out;
    logic                         readout;
    logic                         csr;
    logic                         ports;
  } reset_t;

  // Link record
  typedef enum logic [KIND_W-1:0] {
    KIND_HIT   = 3'd0,
    KIND_EMPTY = 3'd1,
    KIND_AUX   = 3'd2,
    KIND_SYNC  = 3'd3
  } link_kind_e;

  typedef struct packed {
    logic [LFRAME_W-1:0] frame;
    logic [KIND_W-1:0]   kind;
    logic                last;
    logic [CH_W-1:0]     channel;
    logic [RAW_W-1:0]    value;
  } link_rec_t;

  // Calibration table entry
  typedef struct packed {
    logic              enable;
    logic [GAIN_W-1:0] gain;
    logic [PED_W-1:0]  pedestal;
  } cal_entry_t;

  localparam int PED_FRAC = 4;
  localparam int GAIN_FRAC = 12;
  localparam int CAL_FRAC = PED_FRAC + GAIN_FRAC;

  // Aux lines on hodoscope links
  localparam int AUX_LED = 0;
  localparam int AUX_COSMIC_TOP = 1;
  localparam int AUX_COSMIC_BOTTOM = 2;

  // Cluster from compact onwards
  typedef struct packed {
    frame_t                 frame;
    logic                   top;
    logic [COL_W-1:0]       col;
    logic [ROW_W-1:0]       row;
    sum_t                   energy;
    logic [NHIT_W-1:0]      nhits;
    logic [2:0][LINE_W-1:0] colsum;
    logic [2:0][LINE_W-1:0] rowsum;
    logic                   align_err;
    logic                   overflow;
  } cluster_t;

  // Seed candidate data per position
  typedef struct packed {
    sum_t                   energy;
    logic [NHIT_W-1:0]      nhits;
    logic [2:0][LINE_W-1:0] colsum;
    logic [2:0][LINE_W-1:0] rowsum;
  } seed_data_t;

  // Hodoscope flags per cluster
  typedef struct packed {
    logic l1l2x;
    logic l1l2;
    logic l2;
    logic l1;
  } hodo_flags_t;

  // Position of one cluster: exact weighted sums, centroid, radius and angle
  typedef struct packed {
    logic signed [SXY_W-1:0]   sx;
    logic signed [SXY_W-1:0]   sy;
    logic signed [XY_W-1:0]    x;
    logic signed [XY_W-1:0]    y;
    logic [RADIUS_W-1:0]       radius;
    logic signed [ANGLE_W-1:0] angle;
  } position_t;

  // Record and event word types
  localparam logic [TYPE_W-1:0] TYPE_HEADER = 9'h0D0;
  localparam logic [TYPE_W-1:0] TYPE_TRAILER = 9'h0D1;
  localparam logic [TYPE_W-1:0] TYPE_CLUSTER = 9'h0D2;
  localparam logic [TYPE_W-1:0] TYPE_SINGLE = 9'h0D3;
  localparam logic [TYPE_W-1:0] TYPE_PAIR = 9'h0D4;
  localparam logic [TYPE_W-1:0] TYPE_CALIB = 9'h0D5;
  localparam logic [TYPE_W-1:0] TYPE_MULT = 9'h0D6;
  localparam logic [TYPE_W-1:0] TYPE_MASK = 9'h0D7;
  localparam logic [TYPE_W-1:0] TYPE_POSITION = 9'h0D8;
  localparam logic [TYPE_W-1:0] TYPE_POLAR = 9'h0D9;

  // Single decision bits
  typedef struct packed {
    logic l1l2x;
    logic l1l2;
    logic l2;
    logic l1;
    logic pde;
    logic xmin;
    logic nmin;
    logic emax;
    logic emin;
  } single_cuts_t;

  // Frame has reached the target, within half the 16-bit frame range
  function automatic logic frame_reached(input frame_t frame, input frame_t target);
    frame_t difference;
    difference = frame - target;
    return !difference[FRAME_W-1];
  endfunction

  // Signed column number X, without zero
  function automatic logic signed [COL_W-1:0] col_to_x(input logic [COL_W-1:0] col);
    if (col < COL_W'(HALF_COLS)) begin
      return $signed(col) - $signed(COL_W'(HALF_COLS));
    end
    return $signed(col) - $signed(COL_W'(HALF_COLS)) + COL_W'(1);
  endfunction

  // Saturate a sum to the record energy field
  function automatic energy_t saturate_energy(input sum_t energy);
    return (energy > SUM_W'((1 << E_W) - 1)) ? energy_t'((1 << E_W) - 1) : energy[E_W-1:0];
  endfunction

  // Cluster record
  function automatic record_t cluster_record(input cluster_t cluster);
    record_t word;
    logic [ROW_W-1:0] yfield;
    yfield = cluster.row - ROW_W'(HALF_ROWS);
    word = '0;
    word[63:55] = TYPE_CLUSTER;
    word[54:42] = saturate_energy(cluster.energy);
    word[41:38] = yfield;
    word[37:32] = col_to_x(cluster.col);
    word[31] = cluster.align_err;
    word[30] = cluster.overflow;
    word[29:14] = cluster.frame;
    word[13:10] = cluster.nhits;
    word[9:0] = cluster.frame[9:0];
    return word;
  endfunction

  // Singles record
  function automatic record_t single_record(input logic [2:0] instance_id, input logic top,
                                            input single_cuts_t cuts, input logic [1:0] slot,
                                            input frame_t frame, input logic align_err);
    record_t word;
    word = '0;
    word[63:55] = TYPE_SINGLE;
    word[54:52] = instance_id;
    word[51] = top;
    word[50:42] = cuts;
    word[41:32] = frame[9:0];
    word[31] = align_err;
    word[17:16] = slot;
    word[15:0] = frame;
    return word;
  endfunction

  // Position records, each pair following its cluster record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t position_xy_record(input position_t position);
    record_t word;
    word = '0;
    word[63:55] = TYPE_POSITION;
    word[54:37] = position.x;
    word[36:19] = position.y;
    return word;
  endfunction

  function automatic record_t position_polar_record(input position_t position);
    record_t word;
    word = '0;
    word[63:55] = TYPE_POLAR;
    word[54:37] = position.radius;
    word[36:21] = position.angle;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pair decision bits
  typedef struct packed {
    logic coplanar;
    logic edist;
    logic diff;
    logic sum;
    logic energy;
  } pair_cuts_t;

  // Pair record
  function automatic record_t pair_record(input logic [2:0] instance_id, input pair_cuts_t cuts,
                                          input logic [2:0] dt, input logic [1:0] top_slot,
                                          input logic [1:0] bottom_slot, input frame_t frame,
                                          input logic align_err);
    record_t word;
    word = '0;
    word[63:55] = TYPE_PAIR;
    word[54:52] = instance_id;
    word[50:46] = cuts;
    word[41:32] = frame[9:0];
    word[31] = align_err;
    word[30:28] = dt;
    word[27:26] = top_slot;
    word[25:24] = bottom_slot;
    word[15:0] = frame;
    return word;
  endfunction

  // Multiplicity record
  function automatic record_t mult_record(
      input logic [MULT_TOTAL_W-1:0] total, input logic [MULT_HALF_W-1:0] bottom,
      input logic [MULT_HALF_W-1:0] top, input frame_t frame, input logic align_err);
    record_t word;
    word = '0;
    word[63:55] = TYPE_MULT;
    word[54:47] = total;
    word[46:40] = bottom;
    word[39:33] = top;
    word[31] = align_err;
    word[25:16] = frame[9:0];
    word[15:0] = frame;
    return word;
  endfunction

  // Calibration trigger bits and flags
  typedef struct packed {
    logic pulser;
    logic hodo;
    logic cosmic;
    logic led;
  } calib_fire_t;

  typedef struct packed {
    logic hodo_bottom;
    logic hodo_top;
    logic cosmic_bottom;
    logic cosmic_top;
  } calib_flags_t;

  // Calibration record
  function automatic record_t calib_record(input calib_fire_t fire, input calib_flags_t flags,
                                           input frame_t frame, input logic align_err);
    record_t word;
    word = '0;
    word[63:55] = TYPE_CALIB;
    word[54:51] = fire;
    word[50:47] = flags;
    word[41:32] = frame[9:0];
    word[31] = align_err;
    word[15:0] = frame;
    return word;
  endfunction

  // Run and cluster configuration
  typedef struct packed {
    logic [ALIGN_W-1:0]   align_delay;
    logic [LATENCY_W-1:0] latency;
  } cfg_run_t;

  typedef struct packed {
    logic [NSAMP_W-1:0] nsamples;
    energy_t            seed_threshold;
    logic [K_W-1:0]     hit_window;
  } cfg_cluster_t;

  // Singles instance configuration
  typedef struct packed {
    logic                    enable;
    logic                    xmin_enable;
    logic                    pde_enable;
    logic                    l1_enable;
    logic                    l2_enable;
    logic                    l1l2_enable;
    logic                    l1l2x_enable;
    sum_t                    emin;
    sum_t                    emax;
    logic [NHIT_W-1:0]       nmin;
    logic signed [COL_W-1:0] xmin;
    logic [3:0][COEF_W-1:0]  pde;
  } cfg_single_t;

  // Trigger output configuration
  typedef struct packed {
    logic [TRIG_BITS-1:0][SRC_W-1:0]      map;
    logic [TRIG_BITS-1:0][PRESCALE_W-1:0] prescale;
  } cfg_trig_t;

  // Readout configuration
  typedef struct packed {
    logic [WINDOW_W-1:0]     before_frames;
    logic [WINDOW_W-1:0]     after_frames;
    logic [WORD_LIMIT_W-1:0] word_limit;
  } cfg_readout_t;

  // Pair instance configuration
  typedef struct packed {
    logic                  enable;
    logic                  sum_enable;
    logic                  diff_enable;
    logic                  edist_enable;
    logic                  coplanar_enable;
    sum_t                  emin;
    sum_t                  emax;
    logic [NHIT_W-1:0]     nmin;
    logic [PAIR_SUM_W-1:0] sum_min;
    logic [PAIR_SUM_W-1:0] sum_max;
    sum_t                  diff_max;
    logic [EDIST_F_W-1:0]  edist_f;
    sum_t                  edist_threshold;
    logic [ANGLE_W-1:0]    coplanar_max;
    logic [K_W-1:0]        window;
  } cfg_pair_t;

  // Hodoscope configuration
  typedef struct packed {
    energy_t               hit_threshold;
    logic [TILE_SUM_W-1:0] tile_threshold;
    logic [PERSIST_W-1:0]  persist;
  } cfg_hodo_t;

  // Multiplicity configuration
  typedef struct packed {
    logic                     enable;
    sum_t                     emin;
    sum_t                     emax;
    logic [NHIT_W-1:0]        nmin;
    logic [MULT_WINDOW_W-1:0] window;
    logic [MULT_HALF_W-1:0]   top_min;
    logic [MULT_HALF_W-1:0]   bottom_min;
    logic [MULT_TOTAL_W-1:0]  total_min;
  } cfg_mult_t;

  // Calibration trigger configuration
  typedef struct packed {
    logic                       led_enable;
    logic                       cosmic_top_enable;
    logic                       cosmic_bottom_enable;
    logic                       hodo_top_enable;
    logic                       hodo_bottom_enable;
    logic                       pulser_enable;
    logic                       pulser_random;
    logic [RAW_W-1:0]           led_threshold;
    logic [RAW_W-1:0]           cosmic_threshold;
    logic [COSMIC_WINDOW_W-1:0] cosmic_window;
    logic [PULSER_W-1:0]        pulser_step;
  } cfg_calib_t;

  // Histogram configuration
  typedef struct packed {
    logic                    filter_enable;
    logic [XTAL_W-1:0]       filter_crystal;
    logic [HIST_SHIFT_W-1:0] energy_shift;
  } cfg_hist_t;

  // Whole shadow configuration
  typedef struct packed {
    cfg_run_t                      run;
    cfg_cluster_t                  cluster;
    cfg_single_t [NUM_SINGLES-1:0] single;
    cfg_trig_t                     trig;
    cfg_readout_t                  readout;
    cfg_pair_t [NUM_PAIRS-1:0]     pair;
    cfg_hodo_t                     hodo;
    cfg_mult_t                     mult;
    cfg_calib_t                    calib;
    cfg_hist_t                     hist;
  } cfg_t;

  // Trigger sources
  localparam int SRC_SINGLE_TOP = 0;
  localparam int SRC_SINGLE_BOTTOM = 4;
  localparam int SRC_PAIR = 8;
  localparam int SRC_LED = 12;
  localparam int SRC_COSMIC = 13;
  localparam int SRC_HODO = 14;
  localparam int SRC_PULSER = 15;
  localparam int SRC_MULT = 16;
  localparam int SRC_NONE = 31;

  // Configuration reset values
  localparam int RESET_ALIGN_DELAY = 48;
  localparam int RESET_LATENCY = 256;
  localparam int RESET_NSAMPLES = 1;
  localparam int RESET_SEED_THRESHOLD = 100;
  localparam int RESET_HIT_WINDOW = 4;
  localparam int RESET_BEFORE = 2;
  localparam int RESET_AFTER = 2;
  localparam int RESET_WORD_LIMIT = 4095;
  localparam int RESET_XMIN = -32;
  localparam int RESET_PAIR_WINDOW = 4;
  localparam int RESET_MULT_WINDOW = 1;
  localparam int RESET_HIST_SHIFT = 5;

  // Build the reset configuration
  function automatic cfg_t cfg_reset();
    cfg_t cfg;
    cfg = '0;
    cfg.run.align_delay = ALIGN_W'(RESET_ALIGN_DELAY);
    cfg.run.latency = LATENCY_W'(RESET_LATENCY);
    cfg.cluster.nsamples = NSAMP_W'(RESET_NSAMPLES);
    cfg.cluster.seed_threshold = E_W'(RESET_SEED_THRESHOLD);
    cfg.cluster.hit_window = K_W'(RESET_HIT_WINDOW);
    cfg.readout.before_frames = WINDOW_W'(RESET_BEFORE);
    cfg.readout.after_frames = WINDOW_W'(RESET_AFTER);
    cfg.readout.word_limit = WORD_LIMIT_W'(RESET_WORD_LIMIT);
    for (int i = 0; i < NUM_SINGLES; i++) begin
      cfg.single[i].emax = '1;
      cfg.single[i].xmin = COL_W'(RESET_XMIN);
    end
    for (int b = 0; b < TRIG_BITS; b++) begin
      cfg.trig.map[b] = SRC_W'(SRC_NONE);
    end
    for (int i = 0; i < NUM_PAIRS; i++) begin
      cfg.pair[i].emax = '1;
      cfg.pair[i].sum_max = '1;
      cfg.pair[i].diff_max = '1;
      cfg.pair[i].coplanar_max = '1;
      cfg.pair[i].window = K_W'(RESET_PAIR_WINDOW);
    end
    cfg.mult.emax = '1;
    cfg.mult.window = MULT_WINDOW_W'(RESET_MULT_WINDOW);
    cfg.hist.energy_shift = HIST_SHIFT_W'(RESET_HIST_SHIFT);
    return cfg;
  endfunction

  // Link error counters
  typedef enum logic [2:0] {
    LCNT_LATE       = 3'd0,
    LCNT_MISSING    = 3'd1,
    LCNT_DUPLICATE  = 3'd2,
    LCNT_INCOMPLETE = 3'd3,
    LCNT_PROTOCOL   = 3'd4,
    LCNT_OVERFLOW   = 3'd5,
    LCNT_UNLOCKED   = 3'd6,
    LCNT_FLUSHED    = 3'd7
  } link_counter_e;
  localparam int NUM_LINK_COUNTERS = 8;

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_SYNC_STATUS = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_MASK = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_MON_CTRL = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_LOCKED = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_ALIGN_DELAY = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] REG_LATENCY = 16'h1004;
  localparam logic [APB_ADDR_W-1:0] REG_NSAMPLES = 16'h1008;
  localparam logic [APB_ADDR_W-1:0] REG_SEED_THRESHOLD = 16'h100C;
  localparam logic [APB_ADDR_W-1:0] REG_HIT_WINDOW = 16'h1010;
  localparam logic [APB_ADDR_W-1:0] REG_RO_BEFORE = 16'h1020;
  localparam logic [APB_ADDR_W-1:0] REG_RO_AFTER = 16'h1024;
  localparam logic [APB_ADDR_W-1:0] REG_RO_WORD_LIMIT = 16'h1028;
  localparam logic [APB_ADDR_W-1:0] REG_HODO_HIT_THRESHOLD = 16'h1030;
  localparam logic [APB_ADDR_W-1:0] REG_HODO_TILE_THRESHOLD = 16'h1034;
  localparam logic [APB_ADDR_W-1:0] REG_HODO_PERSIST = 16'h1038;
  localparam logic [APB_ADDR_W-1:0] REG_MULT_CTRL = 16'h1040;
  localparam logic [APB_ADDR_W-1:0] REG_MULT_EMIN = 16'h1044;
  localparam logic [APB_ADDR_W-1:0] REG_MULT_EMAX = 16'h1048;
  localparam logic [APB_ADDR_W-1:0] REG_MULT_NMIN = 16'h104C;
  localparam logic [APB_ADDR_W-1:0] REG_MULT_WINDOW = 16'h1050;
  localparam logic [APB_ADDR_W-1:0] REG_MULT_MIN = 16'h1054;
  localparam logic [APB_ADDR_W-1:0] REG_CALIB_CTRL = 16'h1060;
  localparam logic [APB_ADDR_W-1:0] REG_LED_THRESHOLD = 16'h1064;
  localparam logic [APB_ADDR_W-1:0] REG_COSMIC_THRESHOLD = 16'h1068;
  localparam logic [APB_ADDR_W-1:0] REG_COSMIC_WINDOW = 16'h106C;
  localparam logic [APB_ADDR_W-1:0] REG_PULSER_STEP = 16'h1070;
  localparam logic [APB_ADDR_W-1:0] REG_HIST_CTRL = 16'h1080;
  localparam logic [APB_ADDR_W-1:0] REG_SINGLE_BASE = 16'h1100;
  localparam int SINGLE_STRIDE = 'h40;
  localparam logic [APB_ADDR_W-1:0] REG_PAIR_BASE = 16'h1200;
  localparam int PAIR_STRIDE = 'h40;
  localparam logic [APB_ADDR_W-1:0] REG_TRIG_MAP_BASE = 16'h1400;
  localparam logic [APB_ADDR_W-1:0] REG_PRESCALE_BASE = 16'h1480;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_TABLE_BASE = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] REG_GEO_COL_BASE = 16'h6000;
  localparam logic [APB_ADDR_W-1:0] REG_GEO_ROW_BASE = 16'h6200;
  localparam logic [APB_ADDR_W-1:0] REG_HODO_MATCH_BASE = 16'h6400;
  localparam logic [APB_ADDR_W-1:0] REG_HODO_RANGE_BASE = 16'h6600;

  // Table bus entries, one per word of the table window at 0x4000
  localparam logic [TBL_INDEX_W-1:0] TBL_CAL_BASE = 12'h000;
  localparam logic [TBL_INDEX_W-1:0] TBL_GEO_COL_BASE = 12'h800;
  localparam logic [TBL_INDEX_W-1:0] TBL_GEO_ROW_BASE = 12'h880;
  localparam logic [TBL_INDEX_W-1:0] TBL_HODO_MATCH_BASE = 12'h900;
  localparam logic [TBL_INDEX_W-1:0] TBL_HODO_RANGE_BASE = 12'h980;
  localparam int TBL_HODO_MATCH_ENTRIES = 2 * TILES;
  localparam int TBL_HODO_RANGE_ENTRIES = NUM_TILES;
  localparam logic [APB_ADDR_W-1:0] MON_LINK_BASE = 16'h8000;
  localparam int MON_LINK_STRIDE = 'h20;
  localparam logic [APB_ADDR_W-1:0] MON_TRIG_BASE = 16'h9000;
  localparam logic [APB_ADDR_W-1:0] MON_COMPACT_BASE = 16'h9200;
  localparam logic [APB_ADDR_W-1:0] MON_READOUT_BASE = 16'h9300;
  localparam logic [APB_ADDR_W-1:0] MON_TIMEBASE_BASE = 16'h9400;
  localparam logic [APB_ADDR_W-1:0] MON_SOURCE_BASE = 16'h9500;
  localparam logic [APB_ADDR_W-1:0] MON_HIST_RATE_BASE = 16'hA000;
  localparam logic [APB_ADDR_W-1:0] MON_HIST_ENERGY_BASE = 16'hB000;

endpackage

// Readout constants and types
package tct_readout_pkg;

  import tct_pkg::*;

  // Record ring rows, read a group of words at a time
  localparam int GROUP_WORDS = 4;
  localparam int ROW_GROUPS = ROW_WORDS / GROUP_WORDS;
  localparam int GROUP_W = GROUP_WORDS * RECORD_W;
  localparam int WORD_INDEX_W = $clog2(ROW_WORDS);
  localparam int GROUP_INDEX_W = (ROW_GROUPS > 1) ? $clog2(ROW_GROUPS) : 1;
  localparam int GROUP_OFFSET_W = $clog2(GROUP_WORDS);
  localparam int ROW_COUNT_W = $clog2(ROW_WORDS + 1);
  typedef logic [GROUP_WORDS-1:0][RECORD_W-1:0] group_t;

  // Ring reads, cycles from request to data. The group is registered once more after the RAM.
  localparam int GROUP_READ_LATENCY = RAM_READ_LATENCY + 1;
  localparam int INDEX_READ_LATENCY = RAM_READ_LATENCY;

  // Slots of one frame, in ring order, each cluster followed by its position and polar records
  localparam int CLUSTER_WORDS = 3;
  localparam int HALF_WORDS = CLUSTER_WORDS * MAX_CLUSTERS;
  localparam int SINGLE_BASE = 2 * HALF_WORDS;
  localparam int PAIR_BASE = SINGLE_BASE + 2 * NUM_SINGLES;
  localparam int MULT_SLOT = PAIR_BASE + NUM_PAIRS;
  localparam int CALIB_SLOT = MULT_SLOT + 1;
  localparam int FRAME_WORDS = CALIB_SLOT + 1;

  // Trailer flags
  localparam int TRAILER_TRUNC_BIT = 54;
  localparam int TRAILER_LOST_BIT = 53;
  localparam int TRAILER_DROPPED_BIT = 52;

  // Gather slots, indexed by frame number. After a lowered ALIGN_DELAY a frame is read at T_F + 60,
  // when records of frames up to 55 later can have arrived, so 32 slots would be too few.
  localparam int GATHER_SLOTS = 64;
  localparam int GATHER_SLOT_W = $clog2(GATHER_SLOTS);
  localparam int GATHER_ADDR_W = GATHER_SLOT_W + 1;

  // Frame index
  localparam int INDEX_ADDR_W = $clog2(INDEX_FRAMES);

  // Windows and ageing. A queued accept expires once the writer is EXPIRE_LAG frames past it and
  // every row holds one of the last INDEX_FRAMES frames, written without a gap.
  localparam int MAX_WINDOW = (1 << WINDOW_W) - 1;
  localparam int WINDOW_FRAMES_W = WINDOW_W + 1;
  localparam int EXPIRE_LAG = INDEX_FRAMES + MAX_WINDOW;

  // An accept also expires 24,576 frames behind the writer whatever the rows hold, so that it
  // never reads a row holding a frame 65,536 later with the same number. The longest wait of an
  // accept for a released frame behind a full queue of 63-frame events with the stream running
  // is about 21,500 frames in the large build, and the margin below 32,768 is far larger than any
  // jump of the writer's frame, which the signed lag must not skip.
  localparam int ALIAS_LAG = 24_576;

  // Accept queue
  localparam int L1A_COUNT_W = $clog2(L1A_DEPTH + 1);
  localparam int BUSY_LEVEL = (L1A_DEPTH > 4) ? L1A_DEPTH - 4 : 1;

  // Busy window term, in cycles. An accept may arrive up to L1A_LATE_FRAMES after its trigger
  // word, and the term is kept only where the index outlasts that.
  localparam int L1A_LATE_FRAMES = 512;
  localparam int BUSY_MARGIN = 16;
  localparam int BUSY_EVENT_GAPS = 16;
  localparam bit BUSY_WINDOW_TERM = INDEX_FRAMES > L1A_LATE_FRAMES + LATENCY_MAX;

  // Event words
  localparam int WORD_COUNT_W = 16;
  localparam int MASK_INDEX_W = (MASK_WORDS > 1) ? $clog2(MASK_WORDS) : 1;
  localparam int MASK_BITS = MASK_WORDS * MASK_LINKS_PER_WORD * CH_PER_LINK;
  localparam int MASK_WORD_BITS = MASK_LINKS_PER_WORD * CH_PER_LINK;

  // Frame index entry, also the span of one frame in the ring
  typedef struct packed {
    frame_t                 frame;
    logic [ROW_COUNT_W-1:0] count;
  } index_entry_t;

endpackage

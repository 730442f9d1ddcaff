// Readout constants and types
package tct_readout_pkg;

  import tct_pkg::*;

  // Record ring banks
  localparam int RING_BANKS = 16;
  localparam int BANK_W = $clog2(RING_BANKS);
  localparam int RING_ADDR_W = $clog2(RING_WORDS);
  localparam int BANK_DEPTH = RING_WORDS / RING_BANKS;
  localparam int BANK_ROW_W = RING_ADDR_W - BANK_W;

  // Words of one frame, in ring order
  localparam int FRAME_WORDS = 2 * MAX_CLUSTERS + 2 * NUM_SINGLES;
  localparam int FRAME_COUNT_W = $clog2(FRAME_WORDS + 1);
  localparam int SINGLE_BASE = 2 * MAX_CLUSTERS;

  // Gather slots, indexed by frame number
  localparam int GATHER_SLOTS = 32;
  localparam int GATHER_SLOT_W = $clog2(GATHER_SLOTS);
  localparam int GATHER_ADDR_W = GATHER_SLOT_W + 1;

  // Frame index
  localparam int INDEX_ADDR_W = $clog2(INDEX_FRAMES);

  // Windows and ageing
  localparam int MAX_WINDOW = (1 << WINDOW_W) - 1;
  localparam int WINDOW_FRAMES_W = WINDOW_W + 1;
  localparam int EXPIRE_LAG = INDEX_FRAMES + MAX_WINDOW;

  // Word positions count every word written since reset. The width covers every position that an
  // accept can still hold before it expires, at up to 32 words a frame, so the distance from the
  // writer never wraps.
  localparam int POS_SPAN = (EXPIRE_LAG + 2 * MAX_WINDOW + 2) * 32;
  localparam int POS_W = ($clog2(
      POS_SPAN
  ) + 1 > RING_ADDR_W + 2) ? $clog2(
      POS_SPAN
  ) + 1 : RING_ADDR_W + 2;
  typedef logic [POS_W-1:0] pos_t;

  // Accept queue
  localparam int L1A_COUNT_W = $clog2(L1A_DEPTH + 1);
  localparam int BUSY_LEVEL = (L1A_DEPTH > 4) ? L1A_DEPTH - 4 : 1;

  // Event words
  localparam int WORD_COUNT_W = 16;
  localparam int MASK_INDEX_W = (MASK_WORDS > 1) ? $clog2(MASK_WORDS) : 1;
  localparam int MASK_BITS = MASK_WORDS * MASK_LINKS_PER_WORD * CH_PER_LINK;
  localparam int MASK_WORD_BITS = MASK_LINKS_PER_WORD * CH_PER_LINK;

  // Frame index entry
  typedef struct packed {
    frame_t                   frame;
    pos_t                     start;
    logic [FRAME_COUNT_W-1:0] count;
  } index_entry_t;

  // Records of one frame, read back from the ring
  typedef struct packed {
    pos_t                     start;
    logic [FRAME_COUNT_W-1:0] count;
  } frame_span_t;

endpackage

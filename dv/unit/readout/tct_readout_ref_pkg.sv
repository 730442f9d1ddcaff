// Readout reference model

package tct_readout_ref_pkg;
  import tct_pkg::*;

  typedef logic [15:0] mask_t;
  typedef mask_t link_masks_t[NUM_XLINKS];

  // Records of one frame in ring order
  class frame_data;
    record_t words[$];
  endclass

  // A window frame is available while its row still holds it: the frame was written, and frame
  // F + INDEX_FRAMES, the next one of its row, was not
  function automatic logic frame_available(ref frame_data written[frame_t], input frame_t frame);
    return written.exists(frame) && !written.exists(frame_t'(frame + INDEX_FRAMES));
  endfunction

  // Expected event
  typedef struct {
    frame_t  frame;
    logic    dropped;
    int      mode;
    record_t records[$];
    logic    truncated;
    int      before_frames;
    int      after_frames;
  } event_t;

  // Cluster record of a crystal
  function automatic record_t cluster_word(int col, int row, int energy, int nhits, frame_t frame,
                                           logic align_err, logic overflow);
    record_t word;
    int x;
    x = (col < HALF_COLS) ? col - HALF_COLS : col - HALF_COLS + 1;
    word = '0;
    word[63:55] = 9'h0D2;
    word[54:42] = 13'(energy);
    word[41:38] = 4'(row - HALF_ROWS);
    word[37:32] = 6'(x);
    word[31] = align_err;
    word[30] = overflow;
    word[29:14] = frame;
    word[13:10] = 4'(nhits);
    word[9:0] = frame[9:0];
    return word;
  endfunction

  // Seed crystal of a cluster record
  function automatic void cluster_position(record_t word, output int col, output int row);
    int x;
    x   = int'($signed(word[37:32]));
    col = (x < 0) ? x + HALF_COLS : x + HALF_COLS - 1;
    row = int'($signed(word[41:38])) + HALF_ROWS;
  endfunction

  // 5x5 channel masks of every cluster record, cut at the edges and the beam gap
  function automatic void add_mask(ref link_masks_t masks, input record_t word);
    int col;
    int row;
    int low_row;
    int high_row;
    cluster_position(word, col, row);
    low_row  = (row < HALF_ROWS) ? 0 : HALF_ROWS;
    high_row = low_row + HALF_ROWS - 1;
    for (int c = col - 2; c <= col + 2; c++) begin
      for (int r = row - 2; r <= row + 2; r++) begin
        int crystal;
        if (c < 0 || c >= COLS || r < low_row || r > high_row) continue;
        crystal = c * ROWS + r;
        masks[crystal/CH_PER_LINK][crystal%CH_PER_LINK] = 1'b1;
      end
    end
  endfunction

  function automatic record_t mask_word(link_masks_t masks, int index);
    record_t word;
    word = '0;
    word[63:55] = 9'h0D7;
    word[54:48] = 7'(MASK_LINKS_PER_WORD * index);
    for (int k = 0; k < MASK_LINKS_PER_WORD; k++) begin
      int link;
      link = MASK_LINKS_PER_WORD * index + k;
      if (link < NUM_XLINKS) word[16*k+:16] = masks[link];
    end
    return word;
  endfunction

  function automatic record_t header_word(logic dropped, int number, frame_t frame,
                                          int before_frames, int after_frames);
    record_t word;
    word = '0;
    word[63:55] = 9'h0D0;
    word[54] = dropped;
    word[47:32] = 16'(number);
    word[31:16] = frame;
    word[15:8] = 8'(before_frames);
    word[7:0] = 8'(after_frames);
    return word;
  endfunction

  function automatic record_t trailer_word(logic truncated, logic lost, logic dropped,
                                           frame_t frame, int count);
    record_t word;
    word = '0;
    word[63:55] = 9'h0D1;
    word[54] = truncated;
    word[53] = lost;
    word[52] = dropped;
    word[31:16] = frame;
    word[15:0] = 16'(count);
    return word;
  endfunction

  // Cycle of the trigger word of frame F, nine cycles before its records are written: the release
  // of F + 30, or 60 cycles after the release of F where a lowered ALIGN_DELAY released F + 30
  // sooner
  function automatic longint write_trigger(longint frame_release, longint partner_release);
    longint due;
    due = frame_release + 2 * WORD_READY_FRAMES;
    return (due > partner_release) ? due : partner_release;
  endfunction

endpackage

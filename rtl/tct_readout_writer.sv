// Readout ring writer

module tct_readout_writer
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Records of one frame from the gather
    input logic                      i_frame_valid,
    input frame_t                    i_frame,
    input logic                      i_frame_present,
    input logic    [FRAME_WORDS-1:0] i_word_valid,
    input record_t [FRAME_WORDS-1:0] i_word,

    // Ring and index writes
    output logic         [RING_BANKS-1:0]                 o_bank_we,
    output logic         [RING_BANKS-1:0][BANK_ROW_W-1:0] o_bank_row,
    output record_t      [RING_BANKS-1:0]                 o_bank_wdata,
    output logic                                          o_index_we,
    output index_entry_t                                  o_index_wdata,

    // Writer position, updated with the write
    output logic   o_step,
    output frame_t o_step_frame,
    output logic   o_written_valid,
    output frame_t o_written_frame,
    output pos_t   o_write_pos
);

  // Ring order needs no more than one word per bank
  if (FRAME_WORDS > RING_BANKS) begin : g_bank_check
    $error("tct_readout_writer: %0d words a frame exceed %0d banks", FRAME_WORDS, RING_BANKS);
  end

  logic                                             rank_valid_r;
  frame_t                                           rank_frame_r;
  logic                                             rank_present_r;
  logic         [  FRAME_WORDS-1:0]                 rank_word_valid_r;
  record_t      [  FRAME_WORDS-1:0]                 rank_word_r;
  logic         [  FRAME_WORDS-1:0][    BANK_W-1:0] rank_bank_r;
  logic         [FRAME_COUNT_W-1:0]                 rank_count_r;
  pos_t                                             rank_start_r;
  pos_t                                             alloc_pos_r;
  logic         [  FRAME_WORDS-1:0][    BANK_W-1:0] bank_nxt;
  logic         [FRAME_COUNT_W-1:0]                 count_nxt;
  logic         [   RING_BANKS-1:0]                 bank_we_nxt;
  logic         [   RING_BANKS-1:0][BANK_ROW_W-1:0] bank_row_nxt;
  record_t      [   RING_BANKS-1:0]                 bank_wdata_nxt;
  logic                                             write_valid_r;
  logic         [   RING_BANKS-1:0]                 bank_we_r;
  logic         [   RING_BANKS-1:0][BANK_ROW_W-1:0] bank_row_r;
  record_t      [   RING_BANKS-1:0]                 bank_wdata_r;
  index_entry_t                                     index_wdata_r;
  logic                                             index_we_r;
  pos_t                                             write_pos_r;
  logic                                             written_valid_r;
  frame_t                                           written_frame_r;
  logic         [   BANK_ROW_W-1:0]                 base_row;
  logic         [       BANK_W-1:0]                 base_bank;

  // Rank every word and find its bank
  always_comb begin
    logic [FRAME_COUNT_W-1:0] rank;
    rank = '0;
    for (int word = 0; word < FRAME_WORDS; word++) begin
      bank_nxt[word] = alloc_pos_r[BANK_W-1:0] + BANK_W'(rank);
      rank = rank + FRAME_COUNT_W'(i_word_valid[word]);
    end
    count_nxt = i_frame_present ? rank : '0;
  end

  // Allocate positions at ranking, because the next frame is ranked before this one is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_valid_r <= 1'b0;
      alloc_pos_r  <= '0;
    end else begin
      rank_valid_r <= i_frame_valid;
      if (i_frame_valid) begin
        alloc_pos_r <= alloc_pos_r + pos_t'(count_nxt);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_valid) begin
      rank_frame_r <= i_frame;
      rank_present_r <= i_frame_present;
      rank_word_valid_r <= i_frame_present ? i_word_valid : '0;
      rank_word_r <= i_word;
      rank_bank_r <= bank_nxt;
      rank_count_r <= count_nxt;
      rank_start_r <= alloc_pos_r;
    end
  end

  // Steer each word to its bank
  assign base_bank = rank_start_r[BANK_W-1:0];
  assign base_row  = rank_start_r[RING_ADDR_W-1:BANK_W];

  always_comb begin
    bank_we_nxt = '0;
    bank_wdata_nxt = '0;
    for (int bank = 0; bank < RING_BANKS; bank++) begin
      bank_row_nxt[bank] = base_row + BANK_ROW_W'(BANK_W'(bank) < base_bank);
      for (int word = 0; word < FRAME_WORDS; word++) begin
        if (rank_word_valid_r[word] && (rank_bank_r[word] == BANK_W'(bank))) begin
          bank_we_nxt[bank] = 1'b1;
          bank_wdata_nxt[bank] = bank_wdata_nxt[bank] | rank_word_r[word];
        end
      end
    end
  end

  // Write stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      bank_we_r <= '0;
      index_we_r <= 1'b0;
    end else begin
      write_valid_r <= rank_valid_r;
      bank_we_r <= rank_valid_r ? bank_we_nxt : '0;
      index_we_r <= rank_valid_r && rank_present_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rank_valid_r) begin
      bank_row_r <= bank_row_nxt;
      bank_wdata_r <= bank_wdata_nxt;
      index_wdata_r <= '{frame: rank_frame_r, start: rank_start_r, count: rank_count_r};
    end
  end

  // Commit the position with the write, so a reader sees both together
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pos_r <= '0;
      written_valid_r <= 1'b0;
      written_frame_r <= '0;
    end else if (write_valid_r) begin
      write_pos_r <= write_pos_r + pos_t'(index_wdata_r.count);
      written_valid_r <= 1'b1;
      written_frame_r <= index_wdata_r.frame;
    end
  end

  assign o_bank_we = bank_we_r;
  assign o_bank_row = bank_row_r;
  assign o_bank_wdata = bank_wdata_r;
  assign o_index_we = index_we_r;
  assign o_index_wdata = index_wdata_r;
  assign o_step = write_valid_r;
  assign o_step_frame = index_wdata_r.frame;
  assign o_written_valid = written_valid_r;
  assign o_written_frame = written_frame_r;
  assign o_write_pos = write_pos_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // One frame at a time, so the position is current when the next frame is ranked
  a_frame_spacing :
  assert property (i_frame_valid |=> !i_frame_valid);

  // Word count matches the banks written
  a_count_matches :
  assert property (write_valid_r |-> $countones(bank_we_r) == int'(index_wdata_r.count));

  // Words land at consecutive positions
  a_index_start :
  assert property (write_valid_r |-> index_wdata_r.start == write_pos_r);

  a_alloc_ahead :
  assert property (!write_valid_r && !rank_valid_r |-> alloc_pos_r == write_pos_r);
`endif

endmodule

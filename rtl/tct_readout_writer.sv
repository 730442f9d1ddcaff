// Readout ring writer

module tct_readout_writer
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase,

    // Records of one frame from the gather
    input logic                      i_frame_valid,
    input frame_t                    i_frame,
    input logic                      i_frame_present,
    input logic                      i_frame_released,
    input logic    [FRAME_WORDS-1:0] i_word_valid,
    input record_t [FRAME_WORDS-1:0] i_word,

    // Row and index writes, in phase 0
    output logic                            o_row_we,
    output logic         [INDEX_ADDR_W-1:0] o_row,
    output logic         [  ROW_GROUPS-1:0] o_group_we,
    output group_t       [  ROW_GROUPS-1:0] o_row_wdata,
    output index_entry_t                    o_index_wdata,

    // Writer position, updated with the write
    output logic   o_step,
    output frame_t o_step_frame,
    output logic   o_written_valid,
    output frame_t o_written_frame,

    // Rows written since reset
    output logic [INDEX_FRAMES-1:0] o_row_written
);

  localparam int RANK_GROUP = 8;
  localparam int RANK_GROUPS = (FRAME_WORDS + RANK_GROUP - 1) / RANK_GROUP;
  localparam int LOCAL_W = $clog2(RANK_GROUP + 1);

  // A frame must fit its row
  if (FRAME_WORDS > ROW_WORDS) begin : g_row_check
    $error("tct_readout_writer: %0d words a frame exceed a row of %0d", FRAME_WORDS, ROW_WORDS);
  end

  logic                                             rank_valid_r;
  logic                                             rank_hold_r;
  frame_t                                           rank_frame_r;
  logic                                             rank_released_r;
  logic         [ FRAME_WORDS-1:0]                  rank_word_valid_r;
  record_t      [ FRAME_WORDS-1:0]                  rank_word_r;
  logic         [ FRAME_WORDS-1:0][ROW_COUNT_W-1:0] rank_r;
  logic         [ ROW_COUNT_W-1:0]                  rank_count_r;
  logic         [ FRAME_WORDS-1:0][ROW_COUNT_W-1:0] rank_nxt;
  logic         [ RANK_GROUPS-1:0][    LOCAL_W-1:0] group_total;
  logic         [ RANK_GROUPS-1:0][ROW_COUNT_W-1:0] group_base;
  logic         [ ROW_COUNT_W-1:0]                  count_nxt;
  logic         [ FRAME_WORDS-1:0]                  word_valid;
  record_t      [   ROW_WORDS-1:0]                  row_nxt;
  logic         [  ROW_GROUPS-1:0]                  group_we_nxt;
  logic                                             write_allowed;
  logic                                             write_valid_r;
  logic                                             row_we_r;
  logic         [  ROW_GROUPS-1:0]                  group_we_r;
  record_t      [   ROW_WORDS-1:0]                  row_wdata_r;
  index_entry_t                                     index_wdata_r;
  logic         [INDEX_FRAMES-1:0]                  row_written_r;
  logic                                             written_valid_r;
  frame_t                                           written_frame_r;

  // Rank every word within its group of eight, then add the group bases
  assign word_valid = i_frame_present ? i_word_valid : '0;

  always_comb begin
    for (int group = 0; group < RANK_GROUPS; group++) begin
      logic [LOCAL_W-1:0] local_rank;
      local_rank = '0;
      for (int member = 0; member < RANK_GROUP; member++) begin
        if (group * RANK_GROUP + member < FRAME_WORDS) begin
          rank_nxt[group*RANK_GROUP+member] = ROW_COUNT_W'(local_rank);
          local_rank = local_rank + LOCAL_W'(word_valid[group*RANK_GROUP+member]);
        end
      end
      group_total[group] = local_rank;
    end
  end

  always_comb begin
    logic [ROW_COUNT_W-1:0] base;
    base = '0;
    for (int group = 0; group < RANK_GROUPS; group++) begin
      group_base[group] = base;
      base = base + ROW_COUNT_W'(group_total[group]);
    end
    count_nxt = base;
  end

  // Rank stage, held for two cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_valid_r <= 1'b0;
      rank_hold_r  <= 1'b0;
    end else begin
      rank_valid_r <= i_frame_valid;
      rank_hold_r  <= rank_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_valid) begin
      rank_frame_r <= i_frame;
      rank_released_r <= i_frame_released;
      rank_word_valid_r <= word_valid;
      rank_word_r <= i_word;
      rank_count_r <= count_nxt;
      for (int word = 0; word < FRAME_WORDS; word++) begin
        rank_r[word] <= rank_nxt[word] + group_base[word/RANK_GROUP];
      end
    end
  end

  // Steer each word to its place in the row. Word w can only come from slot w or later.
  always_comb begin
    row_nxt = '0;
    for (int place = 0; place < ROW_WORDS; place++) begin
      for (int word = place; word < FRAME_WORDS; word++) begin
        if (rank_word_valid_r[word] && (rank_r[word] == ROW_COUNT_W'(place))) begin
          row_nxt[place] = row_nxt[place] | rank_word_r[word];
        end
      end
    end
    for (int group = 0; group < ROW_GROUPS; group++) begin
      group_we_nxt[group] = rank_count_r > ROW_COUNT_W'(group * GROUP_WORDS);
    end
  end

  // Write every released frame, with or without records, and no frame that was never released
  assign write_allowed = rank_released_r;

  // Write stage, which lands in phase 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      row_we_r <= 1'b0;
      group_we_r <= '0;
    end else begin
      write_valid_r <= rank_hold_r;
      row_we_r <= rank_hold_r && write_allowed;
      group_we_r <= (rank_hold_r && write_allowed) ? group_we_nxt : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rank_hold_r) begin
      row_wdata_r   <= row_nxt;
      index_wdata_r <= '{frame: rank_frame_r, count: rank_count_r};
    end
  end

  // Mark the rows written since reset. The reader takes a frame only from such a row, so no entry
  // left from before a reset is taken, even for a frame that a lowered ALIGN_DELAY skips.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_written_r <= '0;
    end else if (row_we_r) begin
      row_written_r[index_wdata_r.frame[INDEX_ADDR_W-1:0]] <= 1'b1;
    end
  end

  // Commit the position with the write, so a reader sees both together. A frame that is stepped
  // over unwritten leaves the position on the last frame written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_valid_r <= 1'b0;
      written_frame_r <= '0;
    end else begin
      if (row_we_r) begin
        written_valid_r <= 1'b1;
        written_frame_r <= index_wdata_r.frame;
      end
    end
  end

  assign o_row_we = row_we_r;
  assign o_row = index_wdata_r.frame[INDEX_ADDR_W-1:0];
  assign o_group_we = group_we_r;
  assign o_row_wdata = row_wdata_r;
  assign o_index_wdata = index_wdata_r;
  assign o_step = write_valid_r;
  assign o_step_frame = index_wdata_r.frame;
  assign o_written_valid = written_valid_r;
  assign o_written_frame = written_frame_r;
  assign o_row_written = row_written_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // One frame in two cycles, written in phase 0
  a_frame_spacing :
  assert property (i_frame_valid |=> !i_frame_valid);

  a_write_phase :
  assert property (write_valid_r |-> !i_phase);

  // Word count matches the groups written and the words ranked
  a_groups_written :
  assert property (row_we_r |-> $countones(
      group_we_r
  ) == (int'(index_wdata_r.count) + GROUP_WORDS - 1) / GROUP_WORDS);

  a_count_matches :
  assert property (rank_valid_r |-> $countones(rank_word_valid_r) == int'(rank_count_r));

  // Frames are written in order
  frame_t write_step;
  assign write_step = index_wdata_r.frame - written_frame_r;

  a_written_order :
  assert property (write_valid_r && written_valid_r |-> (write_step != '0) &&
      !write_step[FRAME_W-1]);
`endif

endmodule

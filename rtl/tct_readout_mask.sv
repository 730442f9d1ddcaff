// Readout channel mask

module tct_readout_mask
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Event start and cluster records sent
    input logic                    i_clear,
    input logic                    i_cluster_valid,
    input logic        [ROW_W-1:0] i_yfield,
    input logic signed [COL_W-1:0] i_xfield,

    // Mask word
    input  logic    [MASK_INDEX_W-1:0] i_word_index,
    output record_t                    o_word
);

  localparam int WINDOW_REACH = 2;
  localparam int LINK_FIELD_W = 7;

  logic [         COL_W-1:0] seed_col;
  logic [         ROW_W-1:0] seed_row;
  logic                      seed_top;
  logic [          COLS-1:0] col_hit;
  logic [          ROWS-1:0] row_hit;
  logic [     MASK_BITS-1:0] mask_r;
  logic [     MASK_BITS-1:0] window;
  logic [MASK_WORD_BITS-1:0] channels;
  logic [  LINK_FIELD_W-1:0] first_link;

  // Seed of a cluster record
  assign seed_row = i_yfield + ROW_W'(HALF_ROWS);
  assign seed_col = (i_xfield < 0) ? COL_W'(i_xfield + COL_W'(HALF_COLS)) :
      COL_W'(i_xfield + COL_W'(HALF_COLS) - COL_W'(1));
  assign seed_top = seed_row >= ROW_W'(HALF_ROWS);

  // Columns and rows of the 5x5 window, cut at the edges and the beam gap
  always_comb begin
    for (int col = 0; col < COLS; col++) begin
      col_hit[col] = (int'(seed_col) <= col + WINDOW_REACH) &&
          (col <= int'(seed_col) + WINDOW_REACH);
    end
    for (int row = 0; row < ROWS; row++) begin
      row_hit[row] = (int'(seed_row) <= row + WINDOW_REACH) &&
          (row <= int'(seed_row) + WINDOW_REACH) && ((row >= HALF_ROWS) == seed_top);
    end
  end

  always_comb begin
    window = '0;
    for (int col = 0; col < COLS; col++) begin
      for (int row = 0; row < ROWS; row++) begin
        window[col*ROWS+row] = col_hit[col] && row_hit[row];
      end
    end
  end

  // Accumulate over the event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mask_r <= '0;
    end else if (i_cluster_valid) begin
      mask_r <= mask_r | window;
    end
  end

  // Three links a word
  always_comb begin
    channels = '0;
    for (int word = 0; word < MASK_WORDS; word++) begin
      if (i_word_index == MASK_INDEX_W'(word)) begin
        channels = mask_r[word*MASK_WORD_BITS+:MASK_WORD_BITS];
      end
    end
  end

  assign first_link = LINK_FIELD_W'(i_word_index * MASK_LINKS_PER_WORD);
  assign o_word = {TYPE_MASK, first_link, channels};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_record_known :
  assert property (!$isunknown({i_clear, i_cluster_valid}));

  a_seed_in_array :
  assert property (i_cluster_valid |-> (int'(seed_col) < COLS) && (i_xfield != 0));

  // Bits beyond the last crystal stay clear
  if (MASK_BITS > NUM_XTALS) begin : g_pad_check
    a_pad_clear :
    assert property (mask_r[MASK_BITS-1:NUM_XTALS] == '0);
  end
`endif

endmodule

// Seed 3x3 window

module tct_seed_window
  import tct_pkg::*;
#(
    localparam int SLOT_W = $clog2(HISTORY_FRAMES)
) (
    input  logic                                    i_clk,
    input  energy_t    [HALF_XTALS-1:0]             i_energy,
    input  logic       [HALF_XTALS-1:0][SLOT_W-1:0] i_slot,
    input  logic       [HALF_XTALS-1:0]             i_cand,
    input  energy_t                                 i_threshold,
    output logic       [HALF_XTALS-1:0]             o_seed,
    output seed_data_t [HALF_XTALS-1:0]             o_data
);

  localparam int KEY_W = E_W + SLOT_W;
  localparam int COUNT_W = 2;

  // Name the forward comparison steps
  localparam int NEXT_LOW = 0;
  localparam int NEXT_SAME = 1;
  localparam int NEXT_HIGH = 2;

  logic [HALF_XTALS-1:0][KEY_W-1:0] key;
  logic [HALF_XTALS-1:0] hit;
  logic [HALF_XTALS-1:0] beats_up;
  logic [HALF_XTALS-1:0][2:0] beats_next;
  logic [HALF_XTALS-1:0] seed_nxt;
  logic [HALF_XTALS-1:0][LINE_W-1:0] col_line_nxt;
  logic [HALF_XTALS-1:0][LINE_W-1:0] row_line_nxt;
  logic [HALF_XTALS-1:0][COUNT_W-1:0] col_count_nxt;
  logic [HALF_XTALS-1:0] seed_r;
  logic [HALF_XTALS-1:0][LINE_W-1:0] col_line_r;
  logic [HALF_XTALS-1:0][LINE_W-1:0] row_line_r;
  logic [HALF_XTALS-1:0][COUNT_W-1:0] col_count_r;
  seed_data_t [HALF_XTALS-1:0] data_nxt;

  // Form keys
  // A higher slot is an older frame, and the older frame wins on equal energy.
  for (genvar pos = 0; pos < HALF_XTALS; pos++) begin : g_key
    assign key[pos] = {i_energy[pos], i_slot[pos]};
    assign hit[pos] = i_energy[pos] != '0;
  end

  // Compare with higher-index neighbours
  // Each pair is compared once, at its lower crystal index, which wins on an equal key.
  for (genvar col = 0; col < COLS; col++) begin : g_compare_col
    for (genvar row = 0; row < HALF_ROWS; row++) begin : g_compare_row
      localparam int POS = col * HALF_ROWS + row;

      if (row + 1 < HALF_ROWS) begin : g_up
        assign beats_up[POS] = key[POS] >= key[POS+1];
      end else begin : g_up_edge
        assign beats_up[POS] = 1'b1;
      end

      for (genvar step = NEXT_LOW; step <= NEXT_HIGH; step++) begin : g_next
        localparam int NEXT_ROW = row + step - NEXT_SAME;
        if (col + 1 < COLS && NEXT_ROW >= 0 && NEXT_ROW < HALF_ROWS) begin : g_inside
          assign beats_next[POS][step] = key[POS] >= key[(col+1)*HALF_ROWS+NEXT_ROW];
        end else begin : g_edge
          assign beats_next[POS][step] = 1'b1;
        end
      end
    end
  end

  // Decide seeds and take line sums
  for (genvar col = 0; col < COLS; col++) begin : g_seed_col
    for (genvar row = 0; row < HALF_ROWS; row++) begin : g_seed_row
      localparam int POS = col * HALF_ROWS + row;
      logic [7:0] wins;
      energy_t below;
      energy_t above;
      energy_t left;
      energy_t right;

      // Collect the eight neighbour results
      assign wins[0]   = beats_up[POS];
      assign wins[3:1] = beats_next[POS];

      if (row > 0) begin : g_down
        assign wins[4] = !beats_up[POS-1];
        assign below   = i_energy[POS-1];
      end else begin : g_down_edge
        assign wins[4] = 1'b1;
        assign below   = '0;
      end

      if (row + 1 < HALF_ROWS) begin : g_above
        assign above = i_energy[POS+1];
      end else begin : g_above_edge
        assign above = '0;
      end

      // Take the previous column's results in reverse step order
      for (genvar step = NEXT_LOW; step <= NEXT_HIGH; step++) begin : g_back
        localparam int BACK_ROW = row + step - NEXT_SAME;
        if (col > 0 && BACK_ROW >= 0 && BACK_ROW < HALF_ROWS) begin : g_inside
          assign wins[5+step] = !beats_next[(col-1)*HALF_ROWS+BACK_ROW][NEXT_HIGH-step];
        end else begin : g_edge
          assign wins[5+step] = 1'b1;
        end
      end

      if (col > 0) begin : g_left
        assign left = i_energy[POS-HALF_ROWS];
      end else begin : g_left_edge
        assign left = '0;
      end

      if (col + 1 < COLS) begin : g_right
        assign right = i_energy[POS+HALF_ROWS];
      end else begin : g_right_edge
        assign right = '0;
      end

      assign seed_nxt[POS] = i_cand[POS] && hit[POS] && (i_energy[POS] >= i_threshold) && (&wins);

      assign col_line_nxt[POS] = LINE_W'(below) + LINE_W'(i_energy[POS]) + LINE_W'(above);
      assign row_line_nxt[POS] = LINE_W'(left) + LINE_W'(i_energy[POS]) + LINE_W'(right);
      assign col_count_nxt[POS] = COUNT_W'(below != '0) + COUNT_W'(hit[POS]) + COUNT_W'(above != '0);
    end
  end

  // Register seeds and line sums
  always_ff @(posedge i_clk) begin
    seed_r <= seed_nxt;
    col_line_r <= col_line_nxt;
    row_line_r <= row_line_nxt;
    col_count_r <= col_count_nxt;
  end

  // Gather window sums
  for (genvar col = 0; col < COLS; col++) begin : g_sum_col
    for (genvar row = 0; row < HALF_ROWS; row++) begin : g_sum_row
      localparam int POS = col * HALF_ROWS + row;
      logic [ LINE_W-1:0] left_line;
      logic [ LINE_W-1:0] right_line;
      logic [ LINE_W-1:0] below_line;
      logic [ LINE_W-1:0] above_line;
      logic [COUNT_W-1:0] left_count;
      logic [COUNT_W-1:0] right_count;

      if (col > 0) begin : g_left
        assign left_line  = col_line_r[POS-HALF_ROWS];
        assign left_count = col_count_r[POS-HALF_ROWS];
      end else begin : g_left_edge
        assign left_line  = '0;
        assign left_count = '0;
      end

      if (col + 1 < COLS) begin : g_right
        assign right_line  = col_line_r[POS+HALF_ROWS];
        assign right_count = col_count_r[POS+HALF_ROWS];
      end else begin : g_right_edge
        assign right_line  = '0;
        assign right_count = '0;
      end

      if (row > 0) begin : g_below
        assign below_line = row_line_r[POS-1];
      end else begin : g_below_edge
        assign below_line = '0;
      end

      if (row + 1 < HALF_ROWS) begin : g_above
        assign above_line = row_line_r[POS+1];
      end else begin : g_above_edge
        assign above_line = '0;
      end

      assign data_nxt[POS].energy = SUM_W'(left_line) + SUM_W'(col_line_r[POS]) + SUM_W'(right_line);
      assign data_nxt[POS].nhits = NHIT_W'(left_count) + NHIT_W'(col_count_r[POS])
          + NHIT_W'(right_count);
      assign data_nxt[POS].colsum = {right_line, col_line_r[POS], left_line};
      assign data_nxt[POS].rowsum = {above_line, row_line_r[POS], below_line};
    end
  end

  // Register outputs
  always_ff @(posedge i_clk) begin
    o_seed <= seed_r;
    o_data <= data_nxt;
  end

endmodule

// Position geometry tables

module tct_position_geometry
  import tct_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_valid,
    input  frame_t                                      i_frame,
    input  cluster_t [MAX_CLUSTERS-1:0]                 i_cluster,
    input  logic                                        i_commit_pending,
    input  frame_t                                      i_commit_frame,
    input  logic                                        i_tbl_we,
    input  logic     [ TBL_INDEX_W-1:0]                 i_tbl_addr,
    // Entry bits above the position are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [  APB_DATA_W-1:0]                 i_tbl_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [ TBL_INDEX_W-1:0]                 i_tbl_raddr,
    output logic     [  APB_DATA_W-1:0]                 o_tbl_rdata,
    output logic                                        o_switch,
    output logic     [MAX_CLUSTERS-1:0][2:0][GEO_W-1:0] o_col_pos,
    output logic     [MAX_CLUSTERS-1:0][2:0][GEO_W-1:0] o_row_pos
);

  localparam int INDEX_W = COL_W + 1;
  localparam int PITCH = 120;
  localparam int GAP = 160;

  typedef logic [GEO_W-1:0] geo_t;

  geo_t [COLS-1:0] shadow_col_r;
  geo_t [ROWS-1:0] shadow_row_r;
  geo_t [COLS-1:0] active_col_r;
  geo_t [ROWS-1:0] active_row_r;
  geo_t [COLS-1:0] lookup_col;
  geo_t [ROWS-1:0] lookup_row;

  logic switched_r;
  logic switch_now;
  logic col_write;
  logic row_write;
  logic col_read;
  logic row_read;
  logic [TBL_INDEX_W-1:0] col_write_index;
  logic [TBL_INDEX_W-1:0] row_write_index;
  logic [TBL_INDEX_W-1:0] col_read_index;
  logic [TBL_INDEX_W-1:0] row_read_index;

  // Place the defaults on a 15 mm pitch with 20 mm between the halves
  function automatic geo_t default_col(input int col);
    return geo_t'(PITCH * (2 * col - COLS + 1));
  endfunction

  function automatic geo_t default_row(input int row);
    return geo_t'(PITCH * (2 * row - ROWS + 1) + ((row >= HALF_ROWS) ? GAP : -GAP));
  endfunction

  // Pick a column or row position, 0 beyond the array
  function automatic geo_t pick_col(input geo_t [COLS-1:0] table_col,
                                    input logic signed [INDEX_W-1:0] index);
    geo_t value;
    value = '0;
    for (int col = 0; col < COLS; col++) begin
      if (index == INDEX_W'(col)) begin
        value = table_col[col];
      end
    end
    return value;
  endfunction

  function automatic geo_t pick_row(input geo_t [ROWS-1:0] table_row,
                                    input logic signed [INDEX_W-1:0] index);
    geo_t value;
    value = '0;
    for (int row = 0; row < ROWS; row++) begin
      if (index == INDEX_W'(row)) begin
        value = table_row[row];
      end
    end
    return value;
  endfunction

  // Switch at the first frame at or after C
  assign switch_now = i_valid && i_commit_pending && !switched_r && frame_reached(
      i_frame, i_commit_frame
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switched_r <= 1'b0;
    end else if (!i_commit_pending) begin
      switched_r <= 1'b0;
    end else begin
      switched_r <= switched_r || switch_now;
    end
  end

  assign o_switch = switch_now;

  // Decode the table bus
  assign col_write_index = i_tbl_addr - TBL_GEO_COL_BASE;
  assign row_write_index = i_tbl_addr - TBL_GEO_ROW_BASE;
  assign col_read_index = i_tbl_raddr - TBL_GEO_COL_BASE;
  assign row_read_index = i_tbl_raddr - TBL_GEO_ROW_BASE;
  assign col_write = i_tbl_we && (i_tbl_addr >= TBL_GEO_COL_BASE)
      && (col_write_index < TBL_INDEX_W'(COLS));
  assign row_write = i_tbl_we && (i_tbl_addr >= TBL_GEO_ROW_BASE)
      && (row_write_index < TBL_INDEX_W'(ROWS));
  assign col_read = (i_tbl_raddr >= TBL_GEO_COL_BASE) && (col_read_index < TBL_INDEX_W'(COLS));
  assign row_read = (i_tbl_raddr >= TBL_GEO_ROW_BASE) && (row_read_index < TBL_INDEX_W'(ROWS));

  // Write the shadow copy from the table bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int col = 0; col < COLS; col++) begin
        shadow_col_r[col] <= default_col(col);
      end
      for (int row = 0; row < ROWS; row++) begin
        shadow_row_r[row] <= default_row(row);
      end
    end else begin
      for (int col = 0; col < COLS; col++) begin
        if (col_write && col_write_index == TBL_INDEX_W'(col)) begin
          shadow_col_r[col] <= i_tbl_wdata[GEO_W-1:0];
        end
      end
      for (int row = 0; row < ROWS; row++) begin
        if (row_write && row_write_index == TBL_INDEX_W'(row)) begin
          shadow_row_r[row] <= i_tbl_wdata[GEO_W-1:0];
        end
      end
    end
  end

  // Take the shadow copy into the active copy at the switch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int col = 0; col < COLS; col++) begin
        active_col_r[col] <= default_col(col);
      end
      for (int row = 0; row < ROWS; row++) begin
        active_row_r[row] <= default_row(row);
      end
    end else if (switch_now) begin
      active_col_r <= shadow_col_r;
      active_row_r <= shadow_row_r;
    end
  end

  // Read the shadow copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rdata <= '0;
    end else if (col_read) begin
      o_tbl_rdata <= APB_DATA_W'(pick_col(shadow_col_r, INDEX_W'(col_read_index)));
    end else if (row_read) begin
      o_tbl_rdata <= APB_DATA_W'(pick_row(shadow_row_r, INDEX_W'(row_read_index)));
    end else begin
      o_tbl_rdata <= '0;
    end
  end

  // Look up the three columns and rows of every window
  assign lookup_col = switch_now ? shadow_col_r : active_col_r;
  assign lookup_row = switch_now ? shadow_row_r : active_row_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      for (int k = 0; k < 3; k++) begin
        o_col_pos[slot][k] <= pick_col(
            lookup_col, $signed({1'b0, i_cluster[slot].col}) + INDEX_W'(k - 1)
        );
        o_row_pos[slot][k] <= pick_row(
            lookup_row, INDEX_W'($signed({1'b0, i_cluster[slot].row})) + INDEX_W'(k - 1)
        );
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_no_write_while_pending :
  assert property (i_commit_pending |-> !(col_write || row_write));

  // Skip the first cycle after reset, whose reload of the defaults is no switch
  a_active_only_at_switch :
  assert property ($past(
      i_rst_n
  ) && !$past(
      switch_now
  ) |-> $stable(
      active_col_r
  ) && $stable(
      active_row_r
  ));
`endif

endmodule

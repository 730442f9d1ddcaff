// Single-port RAM

module tct_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;

  // Platform macros, as kind numbers
  localparam int NUM_KINDS = 6;
  localparam int KIND_2048X39 = 0;
  localparam int KIND_256X256 = 1;
  localparam int KIND_64X256 = 2;
  localparam int KIND_256X34 = 3;
  localparam int KIND_256X32 = 4;
  localparam int KIND_128X64 = 5;

  function automatic int kind_depth(input int kind);
    unique case (kind)
      KIND_2048X39: return 2048;
      KIND_64X256:  return 64;
      KIND_128X64:  return 128;
      default:      return 256;
    endcase
  endfunction

  function automatic int kind_width(input int kind);
    unique case (kind)
      KIND_2048X39: return 39;
      KIND_256X256: return 256;
      KIND_64X256:  return 256;
      KIND_256X34:  return 34;
      KIND_256X32:  return 32;
      default:      return 64;
    endcase
  endfunction

  function automatic int kind_tiles(input int kind);
    return ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  function automatic int kind_bits(input int kind);
    return kind_depth(kind) * kind_width(kind);
  endfunction

  // Pick the fewest macros, then the fewest bits, so that the floorplan stays small
  function automatic int best_kind();
    int   best;
    logic fewer;
    logic same;
    logic smaller;
    best = 0;
    for (int kind = 1; kind < NUM_KINDS; kind++) begin
      fewer = kind_tiles(kind) < kind_tiles(best);
      same = kind_tiles(kind) == kind_tiles(best);
      smaller = kind_bits(kind) < kind_bits(best);
      if (fewer || (same && smaller)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  // o_rdata holds from the cycle after a read until the next access. The macro leaves it undefined
  // after a write.
  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    localparam int KIND = best_kind();
    localparam int MACRO_DEPTH = kind_depth(KIND);
    localparam int MACRO_WIDTH = kind_width(KIND);
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROW_COUNT = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMN_COUNT = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROW_COUNT > 1) ? $clog2(ROW_COUNT) : 1;
    localparam int ROW_SLOTS = (ROW_COUNT > 1) ? (1 << ROW_WIDTH) : 1;
    localparam int PADDED_WIDTH = COLUMN_COUNT * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] full_addr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata[ROW_SLOTS];

    // Split the address
    assign full_addr = (MACRO_ADDR_WIDTH + ROW_WIDTH)'(i_addr);
    assign macro_addr = full_addr[MACRO_ADDR_WIDTH-1:0];
    assign row = full_addr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign padded_wdata = PADDED_WIDTH'(i_wdata);

    // Macro array
    for (genvar row_index = 0; row_index < ROW_COUNT; row_index++) begin : g_row
      logic row_en;

      assign row_en = i_en && (row == ROW_WIDTH'(row_index));

      for (genvar column = 0; column < COLUMN_COUNT; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end

    // Tie off the unused slots of the row mux
    for (genvar row_index = ROW_COUNT; row_index < ROW_SLOTS; row_index++) begin : g_spare_row
      assign row_rdata[row_index] = '0;
    end

    // Select the row that was read
    if (ROW_COUNT == 1) begin : g_one_row
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end else begin : g_rows
      logic [ROW_WIDTH-1:0] read_row_r;
      logic [PADDED_WIDTH-1:0] selected_rdata;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_row_r <= row;
        end
      end

      assign selected_rdata = row_rdata[read_row_r];
      assign o_rdata = selected_rdata[WIDTH-1:0];
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Skip the first edge, before the parent has seen its own reset
  a_en_known :
  assert property (1'b1 ##1 !$isunknown(i_en));

  a_access_known :
  assert property (i_en |-> !$isunknown({i_we, i_addr}));

  a_addr_range :
  assert property (i_en |-> ({1'b0, i_addr} < (ADDR_WIDTH + 1)'(DEPTH)));
`endif

endmodule

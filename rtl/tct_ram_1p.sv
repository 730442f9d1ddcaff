// Single-port RAM

module tct_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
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

  // Every macro pin is driven by a register and every macro output is registered before the row
  // select, so a macro path is one register to pin or pin to register. A write reaches the array one
  // cycle after its request, and read data appears on o_rdata in the third cycle after its request
  // and holds until the next read returns. The flop array keeps the same timing, so every build
  // behaves alike.
  logic                  req_we_r;
  logic [ADDR_WIDTH-1:0] req_addr_r;
  logic [     WIDTH-1:0] req_wdata_r;

  // Request stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_we_r <= 1'b0;
    end else begin
      req_we_r <= i_en && i_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      req_addr_r  <= i_addr;
      req_wdata_r <= i_wdata;
    end
  end

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r         [DEPTH];
    logic [WIDTH-1:0] array_rdata;
    logic [WIDTH-1:0] array_rdata_r;
    logic [WIDTH-1:0] rdata_r;
    logic             req_read_r;
    logic             array_read_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_read_r   <= 1'b0;
        array_read_r <= 1'b0;
      end else begin
        req_read_r   <= i_en && !i_we;
        array_read_r <= req_read_r;
      end
    end

    // Decode the address over the entries, so that an address past the last entry writes nothing
    // and reads zero
    always_ff @(posedge i_clk) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (req_we_r && (req_addr_r == ADDR_WIDTH'(entry))) begin
          mem_r[entry] <= req_wdata_r;
        end
      end
    end

    always_comb begin
      array_rdata = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (req_addr_r == ADDR_WIDTH'(entry)) begin
          array_rdata = mem_r[entry];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (req_read_r) begin
        array_rdata_r <= array_rdata;
      end
      if (array_read_r) begin
        rdata_r <= array_rdata_r;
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

    logic [ROW_WIDTH-1:0] row;
    logic [ROW_COUNT-1:0] row_en_r;
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata_r[ROW_SLOTS];

    // Decode the row ahead of the request register
    assign row = ROW_WIDTH'((MACRO_ADDR_WIDTH + ROW_WIDTH)'(i_addr) >> MACRO_ADDR_WIDTH);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        row_en_r <= '0;
      end else begin
        for (int row_index = 0; row_index < ROW_COUNT; row_index++) begin
          row_en_r[row_index] <= i_en && (row == ROW_WIDTH'(row_index));
        end
      end
    end

    assign macro_addr   = MACRO_ADDR_WIDTH'(req_addr_r);
    assign padded_wdata = PADDED_WIDTH'(req_wdata_r);

    // Macro array
    for (genvar row_index = 0; row_index < ROW_COUNT; row_index++) begin : g_row
      logic [PADDED_WIDTH-1:0] macro_rdata;
      logic                    row_read_r;

      for (genvar column = 0; column < COLUMN_COUNT; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign macro_rdata[column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en_r[row_index]),
              .we_in  (req_we_r),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en_r[row_index]),
              .we_in  (req_we_r),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en_r[row_index]),
              .we_in  (req_we_r),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en_r[row_index]),
              .we_in  (req_we_r),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en_r[row_index]),
              .we_in  (req_we_r),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en_r[row_index]),
              .we_in  (req_we_r),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end

      // Register the macro output of a read, before any select
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          row_read_r <= 1'b0;
        end else begin
          row_read_r <= row_en_r[row_index] && !req_we_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (row_read_r) begin
          row_rdata_r[row_index] <= macro_rdata;
        end
      end
    end

    // Tie off the unused slots of the row mux
    for (genvar row_index = ROW_COUNT; row_index < ROW_SLOTS; row_index++) begin : g_spare_row
      assign row_rdata_r[row_index] = '0;
    end

    // Select the row that was read
    if (ROW_COUNT == 1) begin : g_one_row
      assign o_rdata = row_rdata_r[0][WIDTH-1:0];
    end else begin : g_rows
      logic                    req_read_r;
      logic                    array_read_r;
      logic [   ROW_WIDTH-1:0] data_row_r;
      logic [   ROW_WIDTH-1:0] out_row_r;
      logic [PADDED_WIDTH-1:0] selected_rdata;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          req_read_r   <= 1'b0;
          array_read_r <= 1'b0;
        end else begin
          req_read_r   <= i_en && !i_we;
          array_read_r <= req_read_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (req_read_r) begin
          data_row_r <= ROW_WIDTH'((MACRO_ADDR_WIDTH + ROW_WIDTH)'(req_addr_r) >> MACRO_ADDR_WIDTH);
        end
        if (array_read_r) begin
          out_row_r <= data_row_r;
        end
      end

      assign selected_rdata = row_rdata_r[out_row_r];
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

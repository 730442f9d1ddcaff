// Two-port RAM, one read and one write

module tct_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata,
    input  logic                  i_re,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;

  // Platform register files, as kind numbers, all 64 bits wide
  localparam int NUM_KINDS = 2;
  localparam int KIND_128X64 = 0;
  localparam int KIND_64X64 = 1;

  function automatic int kind_depth(input int kind);
    return (kind == KIND_64X64) ? 64 : 128;
  endfunction

  function automatic int kind_rows(input int kind);
    return (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
  endfunction

  // Pick the fewest macros, then the shallower one
  function automatic int best_kind();
    int best;
    best = KIND_128X64;
    for (int kind = 1; kind < NUM_KINDS; kind++) begin
      if (kind_rows(kind) <= kind_rows(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  // A read of the address being written returns the old data. o_rdata holds until the next read.
  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    localparam int KIND = best_kind();
    localparam int MACRO_DEPTH = kind_depth(KIND);
    localparam int MACRO_WIDTH = 64;
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROW_COUNT = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMN_COUNT = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROW_COUNT > 1) ? $clog2(ROW_COUNT) : 1;
    localparam int ROW_SLOTS = (ROW_COUNT > 1) ? (1 << ROW_WIDTH) : 1;
    localparam int PADDED_WIDTH = COLUMN_COUNT * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] full_waddr;
    logic [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] full_raddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata[ROW_SLOTS];

    // Split the addresses
    assign full_waddr = (MACRO_ADDR_WIDTH + ROW_WIDTH)'(i_waddr);
    assign full_raddr = (MACRO_ADDR_WIDTH + ROW_WIDTH)'(i_raddr);
    assign macro_waddr = full_waddr[MACRO_ADDR_WIDTH-1:0];
    assign macro_raddr = full_raddr[MACRO_ADDR_WIDTH-1:0];
    assign write_row = full_waddr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign read_row = full_raddr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign padded_wdata = PADDED_WIDTH'(i_wdata);

    // Macro array
    for (genvar row_index = 0; row_index < ROW_COUNT; row_index++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = i_we && (write_row == ROW_WIDTH'(row_index));
      assign row_re = i_re && (read_row == ROW_WIDTH'(row_index));

      for (genvar column = 0; column < COLUMN_COUNT; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .wen_in   (row_we),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(tile_rdata)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .wen_in   (row_we),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(tile_rdata)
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
        if (i_re) begin
          read_row_r <= read_row;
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
  a_enables_known :
  assert property (1'b1 ##1 !$isunknown({i_we, i_re}));

  a_waddr_known :
  assert property (i_we |-> !$isunknown(i_waddr));

  a_raddr_known :
  assert property (i_re |-> !$isunknown(i_raddr));

  a_waddr_range :
  assert property (i_we |-> ({1'b0, i_waddr} < (ADDR_WIDTH + 1)'(DEPTH)));

  a_raddr_range :
  assert property (i_re |-> ({1'b0, i_raddr} < (ADDR_WIDTH + 1)'(DEPTH)));
`endif

endmodule

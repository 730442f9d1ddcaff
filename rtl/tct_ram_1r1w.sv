// Two-port RAM, one read and one write

module tct_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 32,
    parameter int MAX_MACRO_DEPTH = 128,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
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
  localparam int KIND_128X64 = 0;
  localparam int KIND_64X64 = 1;

  function automatic int kind_depth(input int kind);
    return (kind == KIND_64X64) ? 64 : 128;
  endfunction

  function automatic int kind_rows(input int kind);
    return (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
  endfunction

  // Pick the fewest macros no deeper than the limit, then the shallower one
  function automatic int best_kind();
    logic deep_fits;
    logic deep_fewer;
    deep_fits  = kind_depth(KIND_128X64) <= MAX_MACRO_DEPTH;
    deep_fewer = kind_rows(KIND_128X64) < kind_rows(KIND_64X64);
    return (deep_fits && deep_fewer) ? KIND_128X64 : KIND_64X64;
  endfunction

  // Every macro pin is driven by a register and every macro output is registered before the row
  // select, so a macro path is one register to pin or pin to register. A write reaches the array one
  // cycle after its request, and read data appears on o_rdata in the third cycle after its request
  // and holds until the next read returns. A read requested in the same cycle as a write of its
  // address returns the old data. The flop array keeps the same timing, so every build behaves
  // alike.
  logic [ADDR_WIDTH-1:0] req_waddr_r;
  logic [ADDR_WIDTH-1:0] req_raddr_r;
  logic [     WIDTH-1:0] req_wdata_r;

  // Request stage
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      req_waddr_r <= i_waddr;
      req_wdata_r <= i_wdata;
    end
    if (i_re) begin
      req_raddr_r <= i_raddr;
    end
  end

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r         [DEPTH];
    logic [WIDTH-1:0] array_rdata;
    logic [WIDTH-1:0] array_rdata_r;
    logic [WIDTH-1:0] rdata_r;
    logic             req_we_r;
    logic             req_re_r;
    logic             array_read_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_we_r     <= 1'b0;
        req_re_r     <= 1'b0;
        array_read_r <= 1'b0;
      end else begin
        req_we_r     <= i_we;
        req_re_r     <= i_re;
        array_read_r <= req_re_r;
      end
    end

    // Decode the addresses over the entries, so that an address past the last entry writes nothing
    // and reads zero
    always_ff @(posedge i_clk) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (req_we_r && (req_waddr_r == ADDR_WIDTH'(entry))) begin
          mem_r[entry] <= req_wdata_r;
        end
      end
    end

    always_comb begin
      array_rdata = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (req_raddr_r == ADDR_WIDTH'(entry)) begin
          array_rdata = mem_r[entry];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (req_re_r) begin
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
    localparam int MACRO_WIDTH = 64;
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROW_COUNT = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMN_COUNT = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = (ROW_COUNT > 1) ? $clog2(ROW_COUNT) : 1;
    localparam int ROW_SLOTS = (ROW_COUNT > 1) ? (1 << ROW_WIDTH) : 1;
    localparam int PADDED_WIDTH = COLUMN_COUNT * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_COUNT-1:0] row_we_r;
    logic [ROW_COUNT-1:0] row_re_r;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata_r[ROW_SLOTS];

    // Decode the rows ahead of the request registers
    assign write_row = ROW_WIDTH'((MACRO_ADDR_WIDTH + ROW_WIDTH)'(i_waddr) >> MACRO_ADDR_WIDTH);
    assign read_row  = ROW_WIDTH'((MACRO_ADDR_WIDTH + ROW_WIDTH)'(i_raddr) >> MACRO_ADDR_WIDTH);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        row_we_r <= '0;
        row_re_r <= '0;
      end else begin
        for (int row_index = 0; row_index < ROW_COUNT; row_index++) begin
          row_we_r[row_index] <= i_we && (write_row == ROW_WIDTH'(row_index));
          row_re_r[row_index] <= i_re && (read_row == ROW_WIDTH'(row_index));
        end
      end
    end

    assign macro_waddr  = MACRO_ADDR_WIDTH'(req_waddr_r);
    assign macro_raddr  = MACRO_ADDR_WIDTH'(req_raddr_r);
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

        if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .wen_in   (row_we_r[row_index]),
              .ren_in   (row_re_r[row_index]),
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
              .wen_in   (row_we_r[row_index]),
              .ren_in   (row_re_r[row_index]),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(tile_rdata)
          );
        end
      end

      // Register the macro output of a read, before any select
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          row_read_r <= 1'b0;
        end else begin
          row_read_r <= row_re_r[row_index];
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
      logic                    req_re_r;
      logic                    array_read_r;
      logic [   ROW_WIDTH-1:0] data_row_r;
      logic [   ROW_WIDTH-1:0] out_row_r;
      logic [PADDED_WIDTH-1:0] selected_rdata;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          req_re_r     <= 1'b0;
          array_read_r <= 1'b0;
        end else begin
          req_re_r     <= i_re;
          array_read_r <= req_re_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (req_re_r) begin
          data_row_r <= ROW_WIDTH'((MACRO_ADDR_WIDTH + ROW_WIDTH)'(req_raddr_r) >> MACRO_ADDR_WIDTH);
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

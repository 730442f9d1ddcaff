// Record ring and frame index

module tct_readout_ring
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Writer
    input logic         [RING_BANKS-1:0]                 i_bank_we,
    input logic         [RING_BANKS-1:0][BANK_ROW_W-1:0] i_bank_row,
    input record_t      [RING_BANKS-1:0]                 i_bank_wdata,
    input logic                                          i_index_we,
    input index_entry_t                                  i_index_wdata,

    // Word read, data two cycles later
    input  logic                      i_word_re,
    input  logic    [RING_ADDR_W-1:0] i_word_addr,
    output record_t                   o_word,

    // Index read, entry one cycle later
    input  logic                            i_index_re,
    input  logic         [INDEX_ADDR_W-1:0] i_index_addr,
    output index_entry_t                    o_index_entry,
    output logic                            o_index_written
);

  localparam int INDEX_ENTRY_W = $bits(index_entry_t);

  logic    [      BANK_W-1:0] read_bank;
  logic    [  BANK_ROW_W-1:0] read_row;
  logic    [      BANK_W-1:0] read_bank_r;
  record_t [  RING_BANKS-1:0] bank_rdata;
  record_t                    word_r;
  logic    [INDEX_FRAMES-1:0] index_written_r;
  logic                       index_written_read_r;
  logic    [INDEX_ADDR_W-1:0] index_waddr;

  assign read_bank = i_word_addr[BANK_W-1:0];
  assign read_row  = i_word_addr[RING_ADDR_W-1:BANK_W];

  // Banks, written in parallel
  for (genvar bank = 0; bank < RING_BANKS; bank++) begin : g_bank
    tct_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(RECORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (i_bank_we[bank]),
        .i_waddr(i_bank_row[bank]),
        .i_wdata(i_bank_wdata[bank]),
        .i_re   (i_word_re && (read_bank == BANK_W'(bank))),
        .i_raddr(read_row),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Select the bank that was read
  always_ff @(posedge i_clk) begin
    if (i_word_re) begin
      read_bank_r <= read_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= bank_rdata[read_bank_r];
  end

  assign o_word = word_r;

  // Frame index
  assign index_waddr = i_index_wdata.frame[INDEX_ADDR_W-1:0];

  tct_ram_1r1w #(
      .DEPTH(INDEX_FRAMES),
      .WIDTH(INDEX_ENTRY_W)
  ) u_index (
      .i_clk  (i_clk),
      .i_we   (i_index_we),
      .i_waddr(index_waddr),
      .i_wdata(i_index_wdata),
      .i_re   (i_index_re),
      .i_raddr(i_index_addr),
      .o_rdata(o_index_entry)
  );

  // Index entries written since reset. The RAM holds entries from before a reset, and a frame
  // that the release skipped keeps such an entry, so its tag alone cannot tell it apart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_written_r <= '0;
    end else if (i_index_we) begin
      index_written_r[index_waddr] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_index_re) begin
      index_written_read_r <= index_written_r[i_index_addr];
    end
  end

  assign o_index_written = index_written_read_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_write_known :
  assert property (!$isunknown({i_bank_we, i_index_we, i_word_re, i_index_re}));
`endif

endmodule

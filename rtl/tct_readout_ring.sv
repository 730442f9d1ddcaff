// Record ring and frame index

module tct_readout_ring
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_phase,

    // Row write, phase 0
    input logic                            i_row_we,
    input logic         [INDEX_ADDR_W-1:0] i_row,
    input logic         [  ROW_GROUPS-1:0] i_group_we,
    input group_t       [  ROW_GROUPS-1:0] i_row_wdata,
    input index_entry_t                    i_index_wdata,

    // Group read, phase 1, held from GROUP_READ_LATENCY cycles later until the next read returns
    input  logic                       i_group_re,
    input  logic   [ INDEX_ADDR_W-1:0] i_group_row,
    input  logic   [GROUP_INDEX_W-1:0] i_group_index,
    output group_t                     o_group,

    // Index read of a frame and the next, phase 1, entries INDEX_READ_LATENCY cycles later
    input  logic                            i_index_re,
    input  logic         [INDEX_ADDR_W-1:0] i_index_addr,
    output index_entry_t [             1:0] o_index_entry
);

  localparam int GROUP_SLOTS = 1 << GROUP_INDEX_W;

  logic         [        ROW_GROUPS-1:0]                    group_en;
  logic         [      INDEX_ADDR_W-1:0]                    group_addr;
  group_t       [        ROW_GROUPS-1:0]                    group_rdata;
  group_t       [       GROUP_SLOTS-1:0]                    group_slot;
  logic         [GROUP_READ_LATENCY-2:0]                    group_read_r;
  logic         [GROUP_READ_LATENCY-2:0][GROUP_INDEX_W-1:0] group_index_r;
  group_t                                                   group_r;
  logic         [                   1:0]                    bank_en;
  logic         [                   1:0][ INDEX_ADDR_W-2:0] bank_addr;
  index_entry_t [                   1:0]                    bank_rdata;
  logic         [      INDEX_ADDR_W-2:0]                    next_row;
  logic         [INDEX_READ_LATENCY-1:0]                    first_bank_r;

  // A row must be whole groups
  if (ROW_WORDS % GROUP_WORDS != 0) begin : g_group_check
    $error(
        "tct_readout_ring: a row of %0d words is not whole groups of %0d", ROW_WORDS, GROUP_WORDS
    );
  end

  // One memory per group of words, so a read wakes one of them
  assign group_addr = i_row_we ? i_row : i_group_row;

  for (genvar group = 0; group < ROW_GROUPS; group++) begin : g_group
    assign group_en[group] = i_group_we[group] ||
        (i_group_re && (i_group_index == GROUP_INDEX_W'(group)));

    tct_ram_1p #(
        .DEPTH(INDEX_FRAMES),
        .WIDTH(GROUP_W)
    ) u_group (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (group_en[group]),
        .i_we   (i_row_we),
        .i_addr (group_addr),
        .i_wdata(i_row_wdata[group]),
        .o_rdata(group_rdata[group])
    );
  end

  // Follow each group read to its data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_read_r <= '0;
    end else begin
      group_read_r <= {group_read_r[GROUP_READ_LATENCY-3:0], i_group_re};
    end
  end

  // Pad the group mux to a power of two with zeros, so that no index falls past the last group
  for (genvar slot = 0; slot < GROUP_SLOTS; slot++) begin : g_slot
    if (slot < ROW_GROUPS) begin : g_group
      assign group_slot[slot] = group_rdata[slot];
    end else begin : g_spare
      assign group_slot[slot] = '0;
    end
  end

  // Register the selected group, so the group mux stays out of the reader's paths
  always_ff @(posedge i_clk) begin
    group_index_r <= {group_index_r[GROUP_READ_LATENCY-3:0], i_group_index};
    if (group_read_r[GROUP_READ_LATENCY-2]) begin
      group_r <= group_slot[group_index_r[GROUP_READ_LATENCY-2]];
    end
  end

  assign o_group  = group_r;

  // Frame index, banked by frame parity so that a read returns two consecutive frames
  assign next_row = i_index_addr[INDEX_ADDR_W-1:1] + 1'b1;

  for (genvar bank = 0; bank < 2; bank++) begin : g_index
    assign bank_en[bank] = (i_row_we && (i_row[0] == 1'(bank))) || i_index_re;
    // The odd bank holds frame f + 1 in the row of an even f, the even bank in the next row
    assign bank_addr[bank] = i_row_we ? i_row[INDEX_ADDR_W-1:1] :
        ((bank == 0) && i_index_addr[0]) ? next_row : i_index_addr[INDEX_ADDR_W-1:1];

    tct_ram_1p #(
        .DEPTH(INDEX_FRAMES / 2),
        .WIDTH($bits(index_entry_t))
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bank_en[bank]),
        .i_we   (i_row_we),
        .i_addr (bank_addr[bank]),
        .i_wdata(i_index_wdata),
        .o_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    first_bank_r <= {first_bank_r[INDEX_READ_LATENCY-2:0], i_index_addr[0]};
  end

  assign o_index_entry[0] = bank_rdata[first_bank_r[INDEX_READ_LATENCY-1]];
  assign o_index_entry[1] = bank_rdata[!first_bank_r[INDEX_READ_LATENCY-1]];

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  )); a_access_known :
  assert property (!$isunknown({i_row_we, i_group_we, i_group_re, i_index_re}));

  // The writer owns phase 0 and the reader phase 1, so no port sees both in one cycle
  a_write_phase :
  assert property (i_row_we |-> !i_phase);

  a_group_read_phase :
  assert property (i_group_re |-> i_phase);

  a_index_read_phase :
  assert property (i_index_re |-> i_phase);

  // The group count need not be a power of two, so the index must stay in the row
  a_group_index_range :
  assert property (i_group_re |-> int'(i_group_index) < ROW_GROUPS);

  a_groups_with_row :
  assert property (i_group_we != '0 |-> i_row_we);

  a_index_row :
  assert property (i_row_we |-> i_row == i_index_wdata.frame[INDEX_ADDR_W-1:0]);
`endif

endmodule

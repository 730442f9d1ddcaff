// Record ring reduced to the tracked row

module tct_readout_check_ring
  import tct_pkg::*;
  import tct_readout_pkg::*;
  import tct_readout_check_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [INDEX_ADDR_W-1:0] i_tracked_row,

    // Row write
    input logic                            i_row_we,
    input logic         [INDEX_ADDR_W-1:0] i_row,
    input logic         [  ROW_GROUPS-1:0] i_group_we,
    input group_t       [  ROW_GROUPS-1:0] i_row_wdata,
    input index_entry_t                    i_index_wdata,

    // Group read, with a free value for every other row
    input  logic                       i_group_re,
    input  logic   [ INDEX_ADDR_W-1:0] i_group_row,
    input  logic   [GROUP_INDEX_W-1:0] i_group_index,
    input  group_t                     i_free_group,
    output group_t                     o_group,
    output logic                       o_group_tracked,

    // Index read of a frame and the next
    input  logic                            i_index_re,
    input  logic         [INDEX_ADDR_W-1:0] i_index_addr,
    input  index_entry_t [             1:0] i_free_index_entry,
    output index_entry_t [             1:0] o_index_entry,
    output logic         [             1:0] o_index_tracked
);

  typedef logic [GROUP_WORDS-1:0][IDENTITY_W-1:0] group_identity_t;

  group_identity_t [        ROW_GROUPS-1:0]      row_r;
  index_entry_t                                  index_r;
  logic            [GROUP_READ_LATENCY-2:0]      group_read_r;
  logic            [GROUP_READ_LATENCY-2:0]      group_tracked_r;
  group_identity_t [                   1:0]      group_data_r;
  group_identity_t                               group_out_r;
  logic                                          group_out_tracked_r;
  logic            [INDEX_READ_LATENCY-1:0][1:0] index_tracked_r;
  index_entry_t    [                   1:0]      index_data_r;
  logic            [                   1:0]      index_row_tracked;

  // Write the tracked row at once. A read of the real ring takes the row one cycle after its
  // request, which gives the same contents because writes and reads never share a phase.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_row_we && i_row == i_tracked_row) begin
      index_r <= i_index_wdata;
      for (int group = 0; group < ROW_GROUPS; group++) begin
        if (i_group_we[group]) begin
          for (int word = 0; word < GROUP_WORDS; word++) begin
            row_r[group][word] <= identity_bits(i_row_wdata[group][word]);
          end
        end
      end
    end
  end

  // Follow each group read to its data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_read_r <= '0;
      group_out_tracked_r <= 1'b0;
    end else begin
      group_read_r <= {group_read_r[GROUP_READ_LATENCY-3:0], i_group_re};
      if (group_read_r[GROUP_READ_LATENCY-2]) begin
        group_out_tracked_r <= group_tracked_r[GROUP_READ_LATENCY-2];
      end
    end
  end

  // Two data stages suffice, because reads come at most every other cycle
  always_ff @(posedge i_clk) begin
    group_tracked_r <= {group_tracked_r[GROUP_READ_LATENCY-3:0], i_group_row == i_tracked_row};
    if (i_group_re) begin
      group_data_r[0] <= row_r[i_group_index];
    end
    group_data_r[1] <= group_data_r[0];
    if (group_read_r[GROUP_READ_LATENCY-2]) begin
      group_out_r <= group_data_r[1];
    end
  end

  for (genvar word = 0; word < GROUP_WORDS; word++) begin : g_word
    assign o_group[word] = group_out_tracked_r ? identity_word(
        group_out_r[word]
    ) : i_free_group[word];
  end

  assign o_group_tracked = group_out_tracked_r;

  // Index entries of the tracked row, returned INDEX_READ_LATENCY cycles after the read
  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    assign index_row_tracked[entry] = INDEX_ADDR_W'(i_index_addr + entry) == i_tracked_row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_tracked_r <= '0;
    end else begin
      index_tracked_r <= {
        index_tracked_r[INDEX_READ_LATENCY-2:0], i_index_re ? index_row_tracked : 2'b00
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_index_re) begin
      index_data_r[0] <= index_r;
    end
    index_data_r[1] <= index_data_r[0];
  end

  for (genvar entry = 0; entry < 2; entry++) begin : g_index
    assign o_index_entry[entry] = index_tracked_r[INDEX_READ_LATENCY-1][entry]
        ? index_data_r[1] : i_free_index_entry[entry];
  end

  assign o_index_tracked = index_tracked_r[INDEX_READ_LATENCY-1];

endmodule

// Link entry buffer

module tct_link_buffer
  import tct_pkg::*;
#(
    parameter int WIDTH = 24,
    parameter int TAG_W = 7,
    parameter int READS = 8,
    parameter int KEY_W = 0,
    localparam int DEPTH = LINK_BUF_DEPTH,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int PTR_W = ADDR_W + 1,
    localparam int BANKS = (DEPTH < 8) ? DEPTH : 8,
    localparam int BANK_W = $clog2(BANKS),
    localparam int TAG_SLOTS = 2 * READS
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_write,
    input  logic [    TAG_W-1:0]            i_write_tag,
    input  logic [    WIDTH-1:0]            i_write_data,
    input  logic                            i_second,
    output logic [    READS-1:0][WIDTH-1:0] o_data,
    output logic [TAG_SLOTS-1:0]            o_tag_valid,
    output logic [TAG_SLOTS-1:0][TAG_W-1:0] o_tag,
    input  logic [    PTR_W-1:0]            i_advance,
    input  logic                            i_flush,
    output logic [    PTR_W-1:0]            o_flushed,
    output logic [    PTR_W-1:0]            o_count,
    output logic [    TAG_W-1:0]            o_head_tag
);

  // Entries are interleaved over the banks by address, so any run of BANKS consecutive entries
  // takes one entry from each bank and every read port is a mux over the rows of one bank
  localparam int BANK_ROWS = DEPTH / BANKS;
  localparam int BANK_ROW_W = (BANK_ROWS > 1) ? $clog2(BANK_ROWS) : 1;

  logic [BANK_ROWS-1:0][BANKS-1:0][WIDTH-1:0] data_r;
  logic [BANK_ROWS-1:0][BANKS-1:0][TAG_W-1:0] tag_r;
  logic [    PTR_W-1:0]                       write_ptr_r;
  logic [    PTR_W-1:0]                       write_ptr_nxt;
  logic [    PTR_W-1:0]                       head_r;
  logic [    PTR_W-1:0]                       head_nxt;
  logic [    PTR_W-1:0]                       advanced;
  logic [    PTR_W-1:0]                       count;
  logic [    PTR_W-1:0]                       count_r;
  logic [    PTR_W-1:0]                       count_nxt;
  logic [    PTR_W-1:0]                       data_base;

  // Offset from the base of the entry that a bank gives in a lap of the read
  function automatic int slot_offset(input logic [BANK_W-1:0] base_bank, input int slot);
    logic [BANK_W-1:0] bank;
    logic [BANK_W-1:0] lane;
    bank = BANK_W'(slot % BANKS);
    lane = bank - base_bank;
    return int'(lane) + (slot / BANKS) * BANKS;
  endfunction

  function automatic logic [BANK_ROW_W-1:0] slot_row(input logic [PTR_W-1:0] base,
                                                     input logic [PTR_W-1:0] offset);
    logic [ADDR_W-1:0] address;
    address = ADDR_W'(base + offset);
    return BANK_ROW_W'({1'b0, address} >> BANK_W);
  endfunction

  // Keep the occupancy in a register of its own, because the reads compare every offset with it
  assign count = count_r;
  assign count_nxt = i_flush ? '0 : count_r + PTR_W'(i_write) - i_advance;

  // Write at the tail
  assign write_ptr_nxt = write_ptr_r + PTR_W'(i_write);

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      data_r[slot_row(write_ptr_r, '0)][write_ptr_r[BANK_W-1:0]] <= i_write_data;
      tag_r[slot_row(write_ptr_r, '0)][write_ptr_r[BANK_W-1:0]]  <= i_write_tag;
    end
  end

  // Read the frame tags of both halves from the head
  always_comb begin
    for (int slot = 0; slot < TAG_SLOTS; slot++) begin
      int offset;
      offset = slot_offset(head_r[BANK_W-1:0], slot);
      o_tag[slot] = tag_r[slot_row(head_r, PTR_W'(offset))][slot%BANKS];
      o_tag_valid[slot] = offset < int'(count);
    end
  end

  // Read one half of the entries, the first from the head and the second after it. READS is a
  // multiple of BANKS, so data slot k of a half holds the entry of tag slot k of that half.
  assign data_base = head_r + (i_second ? PTR_W'(READS) : '0);

  always_comb begin
    for (int slot = 0; slot < READS; slot++) begin
      o_data[slot] =
          data_r[slot_row(data_base, PTR_W'(slot_offset(data_base[BANK_W-1:0], slot)))][slot%BANKS];
    end
  end

  // Free the entries read, or everything after them on a flush
  assign advanced = head_r + i_advance;
  assign head_nxt = i_flush ? write_ptr_nxt : advanced;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      head_r <= '0;
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      head_r <= head_nxt;
      count_r <= count_nxt;
    end
  end

  assign o_flushed = i_flush ? write_ptr_nxt - advanced : '0;
  assign o_count = count;
  assign o_head_tag = tag_r[slot_row(head_r, '0)][head_r[BANK_W-1:0]];

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The buffer never holds more than its depth, and only held entries are freed
  a_count_bound :
  assert property (count <= PTR_W'(DEPTH));

  // The occupancy register follows the pointers
  a_count_pointers :
  assert property (count_r == write_ptr_r - head_r);

  a_write_room :
  assert property (i_write |-> count < PTR_W'(DEPTH));

  a_advance_held :
  assert property (i_advance <= count);

  a_reads_banked :
  assert property (READS % BANKS == 0);

  // The top KEY_W bits of an entry name its channel, which no frame holds twice
  if (KEY_W > 0) begin : g_key_once
    logic key_held;

    function automatic logic repeats_key(input logic [PTR_W-1:0] offset);
      logic [     PTR_W-1:0] address;
      logic [BANK_ROW_W-1:0] row;
      logic [    BANK_W-1:0] bank;
      address = head_r + offset;
      row = slot_row(address, '0);
      bank = address[BANK_W-1:0];
      return (tag_r[row][bank] == i_write_tag)
          && (data_r[row][bank][WIDTH-1-:KEY_W] == i_write_data[WIDTH-1-:KEY_W]);
    endfunction

    always_comb begin
      key_held = 1'b0;
      if (i_write) begin
        for (int offset = 0; offset < DEPTH; offset++) begin
          if ((offset < int'(count)) && repeats_key(PTR_W'(offset))) begin
            key_held = 1'b1;
          end
        end
      end
    end

    a_key_once :
    assert property (i_write |-> !key_held);
  end

  a_controls_known :
  assert property (!$isunknown({i_write, i_second, i_advance, i_flush}));
`endif

endmodule

// Record ring against its tracked-row model

module tct_readout_ring_check
  import tct_pkg::*;
  import tct_readout_pkg::*;
  import tct_readout_check_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic         [ INDEX_ADDR_W-1:0] i_tracked_row,
    input logic         [GROUP_INDEX_W-1:0] i_tracked_group,
    input logic         [              1:0] i_tracked_word,
    input logic         [              5:0] i_tracked_bit,
    input logic                             i_row_we,
    input logic         [ INDEX_ADDR_W-1:0] i_row,
    input logic         [   ROW_GROUPS-1:0] i_group_we,
    input group_t       [   ROW_GROUPS-1:0] i_row_wdata,
    input index_entry_t                     i_index_wdata,
    input logic                             i_group_re,
    input logic         [ INDEX_ADDR_W-1:0] i_group_row,
    input logic         [GROUP_INDEX_W-1:0] i_group_index,
    input group_t                           i_free_group,
    input logic                             i_index_re,
    input logic         [ INDEX_ADDR_W-1:0] i_index_addr,
    input index_entry_t [              1:0] i_free_index_entry
);

  localparam int BANK_ADDR_W = INDEX_ADDR_W - 1;

  typedef logic [GROUP_WORDS-1:0][IDENTITY_W-1:0] group_identity_t;

  // Pick the tracked identity bit of a word in a group
  function automatic logic group_bit(input group_t group, input logic [1:0] word,
                                     input logic [5:0] bit_index);
    logic [IDENTITY_W-1:0] bits;
    bits = identity_bits(group[word]);
    return bits[bit_index];
  endfunction

  function automatic logic model_bit(input group_identity_t group, input logic [1:0] word,
                                     input logic [5:0] bit_index);
    logic [IDENTITY_W-1:0] bits;
    bits = group[word];
    return bits[bit_index];
  endfunction

  logic                                  started_r = 1'b0;
  logic                                  phase_r;
  logic         [      INDEX_ADDR_W-1:0] tracked_row_r;
  logic         [     GROUP_INDEX_W-1:0] tracked_group_r;
  logic         [                   1:0] tracked_word_r;
  logic         [                   5:0] tracked_bit_r;
  logic         [GROUP_READ_LATENCY-2:0] group_chosen_r;
  logic                                  out_chosen_r;
  group_t                                real_group;
  group_t                                model_group;
  logic                                  model_group_tracked;
  index_entry_t [                   1:0] real_index_entry;
  index_entry_t [                   1:0] model_index_entry;
  logic         [                   1:0] model_index_tracked;
  logic                                  tracked_bank;
  logic         [       BANK_ADDR_W-1:0] tracked_bank_addr;

  tct_readout_ring u_real (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_phase      (phase_r),
      .i_row_we     (i_row_we),
      .i_row        (i_row),
      .i_group_we   (i_group_we),
      .i_row_wdata  (i_row_wdata),
      .i_index_wdata(i_index_wdata),
      .i_group_re   (i_group_re),
      .i_group_row  (i_group_row),
      .i_group_index(i_group_index),
      .o_group      (real_group),
      .i_index_re   (i_index_re),
      .i_index_addr (i_index_addr),
      .o_index_entry(real_index_entry)
  );

  tct_readout_check_ring u_model (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tracked_row     (i_tracked_row),
      .i_row_we          (i_row_we),
      .i_row             (i_row),
      .i_group_we        (i_group_we),
      .i_row_wdata       (i_row_wdata),
      .i_index_wdata     (i_index_wdata),
      .i_group_re        (i_group_re),
      .i_group_row       (i_group_row),
      .i_group_index     (i_group_index),
      .i_free_group      (i_free_group),
      .o_group           (model_group),
      .o_group_tracked   (model_group_tracked),
      .i_index_re        (i_index_re),
      .i_index_addr      (i_index_addr),
      .i_free_index_entry(i_free_index_entry),
      .o_index_entry     (model_index_entry),
      .o_index_tracked   (model_index_tracked)
  );

  // Reset in the first cycle, then alternate the phases from phase 0
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) started_r == i_rst_n);

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      phase_r <= 1'b0;
      tracked_row_r <= i_tracked_row;
      tracked_group_r <= i_tracked_group;
      tracked_word_r <= i_tracked_word;
      tracked_bit_r <= i_tracked_bit;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // Follow one identity bit of one word of one group of the row, each chosen freely
  assume property (@(posedge i_clk) !started_r || (i_tracked_row == tracked_row_r
      && i_tracked_group == tracked_group_r && i_tracked_word == tracked_word_r
      && i_tracked_bit == tracked_bit_r));

  assume property (@(posedge i_clk) int'(i_tracked_group) < ROW_GROUPS
      && int'(i_tracked_bit) < IDENTITY_W);

  // Use the ring as its writer and reader must
  assume property (@(posedge i_clk) !started_r || !i_row_we || !phase_r);

  assume property (@(posedge i_clk) !started_r || !(i_group_re || i_index_re) || phase_r);

  assume property (@(posedge i_clk) !started_r || i_group_we == '0 || i_row_we);

  assume property (@(posedge i_clk) !started_r || !i_group_re || int'(i_group_index) < ROW_GROUPS);

  assign tracked_bank = i_tracked_row[0];
  assign tracked_bank_addr = i_tracked_row[INDEX_ADDR_W-1:1];

  // Note whether each group read is of the chosen group
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      out_chosen_r <= 1'b0;
    end else if (u_model.group_read_r[GROUP_READ_LATENCY-2]) begin
      out_chosen_r <= group_chosen_r[GROUP_READ_LATENCY-2];
    end
  end

  always_ff @(posedge i_clk) begin
    group_chosen_r <= {group_chosen_r[GROUP_READ_LATENCY-3:0], i_group_index == i_tracked_group};
  end

  // The real ring returns what the model returns for the tracked row
  a_group_bit :
  assert property (@(posedge i_clk) !started_r || !model_group_tracked || !out_chosen_r
      || group_bit(
      real_group, i_tracked_word, i_tracked_bit
  ) == group_bit(
      model_group, i_tracked_word, i_tracked_bit
  ));

  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    a_index_entry :
    assert property (@(posedge i_clk) !started_r || !model_index_tracked[entry]
        || real_index_entry[entry] == model_index_entry[entry]);
  end

  // Induction invariants: the tracked bit in the memory with its pending write, and every stage
  // of a read of it
  a_read_control :
  assert property (@(posedge i_clk) !started_r || (u_real.group_read_r == u_model.group_read_r
      && (u_real.group_read_r == '0 || u_real.group_read_r == 3'b001
      || u_real.group_read_r == 3'b010 || u_real.group_read_r == 3'b100
      || u_real.group_read_r == 3'b101) && (phase_r ? !u_real.group_read_r[0]
      && !u_real.group_read_r[2] : !u_real.group_read_r[1])
      && (!u_model.group_read_r[1] || u_model.group_data_r[0] == u_model.group_data_r[1])));

  for (genvar group = 0; group < ROW_GROUPS; group++) begin : g_group
    logic [INDEX_FRAMES-1:0] stored_right;
    logic [INDEX_FRAMES-1:0] read_right;
    logic                    chosen;

    assign chosen = i_tracked_group == GROUP_INDEX_W'(group);

    // Compare each row under its own condition, which keeps the memory reads at fixed addresses
    for (genvar row = 0; row < INDEX_FRAMES; row++) begin : g_row
      group_t stored;
      logic   pending;

      assign stored = u_real.g_group[group].u_group.g_flops.mem_r[row];
      assign pending = u_real.g_group[group].u_group.req_we_r
          && u_real.g_group[group].u_group.req_addr_r == INDEX_ADDR_W'(row);
      assign stored_right[row] = !chosen || i_tracked_row != INDEX_ADDR_W'(row) || model_bit(
          u_model.row_r[group], i_tracked_word, i_tracked_bit
      ) == group_bit(
          pending ? u_real.g_group[group].u_group.req_wdata_r : stored,
          i_tracked_word,
          i_tracked_bit
      );
      assign read_right[row] = !chosen || i_tracked_row != INDEX_ADDR_W'(row) || model_bit(
          u_model.group_data_r[0], i_tracked_word, i_tracked_bit
      ) == group_bit(
          stored, i_tracked_word, i_tracked_bit
      );
    end

    // Start the model from the real tracked row, which is unknown, with any write on its way
    assume property (@(posedge i_clk) started_r || &stored_right);

    a_stored :
    assert property (@(posedge i_clk) !started_r || &stored_right);

    a_write_stage :
    assert property (@(posedge i_clk) !started_r || !u_real.g_group[group].u_group.req_we_r
        || phase_r);

    a_read_request :
    assert property (@(posedge i_clk) !started_r || !u_model.group_read_r[0]
        || u_real.group_index_r[0] != GROUP_INDEX_W'(group) || (
        u_real.g_group[group].u_group.g_flops.req_read_r
        && !u_real.g_group[group].u_group.req_we_r && group_chosen_r[0] == chosen
        && (!u_model.group_tracked_r[0]
        || (u_real.g_group[group].u_group.req_addr_r == i_tracked_row && &read_right))));

    a_read_array :
    assert property (@(posedge i_clk) !started_r || !u_model.group_read_r[1]
        || u_real.group_index_r[1] != GROUP_INDEX_W'(group) || (
        u_real.g_group[group].u_group.g_flops.array_read_r && group_chosen_r[1] == chosen
        && (!u_model.group_tracked_r[1] || !chosen
        || model_bit(
        u_model.group_data_r[1], i_tracked_word, i_tracked_bit
    ) == group_bit(
        u_real.g_group[group].u_group.g_flops.array_rdata_r, i_tracked_word, i_tracked_bit
    ))));

    a_read_data :
    assert property (@(posedge i_clk) !started_r || !u_model.group_read_r[2]
        || u_real.group_index_r[2] != GROUP_INDEX_W'(group) || (group_chosen_r[2] == chosen
        && (!u_model.group_tracked_r[2] || !chosen
        || model_bit(
        u_model.group_data_r[1], i_tracked_word, i_tracked_bit
    ) == group_bit(
        u_real.g_group[group].u_group.g_flops.rdata_r, i_tracked_word, i_tracked_bit
    ))));
  end

  a_out :
  assert property (@(posedge i_clk) !started_r || !u_model.group_out_tracked_r || !out_chosen_r
      || model_bit(
      u_model.group_out_r, i_tracked_word, i_tracked_bit
  ) == group_bit(
      u_real.group_r, i_tracked_word, i_tracked_bit
  ));

  // Index banks
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic [(INDEX_FRAMES/2)-1:0] stored_right;
    logic [(INDEX_FRAMES/2)-1:0] read_right;

    for (genvar address = 0; address < INDEX_FRAMES / 2; address++) begin : g_address
      index_entry_t stored;
      logic         pending;

      assign stored = u_real.g_index[bank].u_bank.g_flops.mem_r[address];
      assign pending = u_real.g_index[bank].u_bank.req_we_r
          && u_real.g_index[bank].u_bank.req_addr_r == BANK_ADDR_W'(address);
      assign stored_right[address] = tracked_bank != 1'(bank)
          || tracked_bank_addr != BANK_ADDR_W'(address)
          || u_model.index_r == (pending ? u_real.g_index[bank].u_bank.req_wdata_r : stored);
      assign read_right[address] = tracked_bank != 1'(bank)
          || tracked_bank_addr != BANK_ADDR_W'(address) || u_model.index_data_r[0] == stored;
    end

    assume property (@(posedge i_clk) started_r || &stored_right);

    a_index_stored :
    assert property (@(posedge i_clk) !started_r || &stored_right);

    a_index_write_stage :
    assert property (@(posedge i_clk) !started_r || !u_real.g_index[bank].u_bank.req_we_r
        || phase_r);

    a_index_request :
    assert property (@(posedge i_clk) !started_r || tracked_bank != 1'(bank)
        || u_model.index_tracked_r[0] == '0 || (u_real.g_index[bank].u_bank.g_flops.req_read_r
        && !u_real.g_index[bank].u_bank.req_we_r
        && u_real.g_index[bank].u_bank.req_addr_r == tracked_bank_addr && &read_right
        && u_real.first_bank_r[0] == (u_model.index_tracked_r[0] == 2'b10 ? !tracked_bank
        : tracked_bank)));

    a_index_array :
    assert property (@(posedge i_clk) !started_r || tracked_bank != 1'(bank)
        || u_model.index_tracked_r[1] == '0 || (u_real.g_index[bank].u_bank.g_flops.array_read_r
        && u_model.index_data_r[1] == u_real.g_index[bank].u_bank.g_flops.array_rdata_r
        && u_real.first_bank_r[1] == (u_model.index_tracked_r[1] == 2'b10 ? !tracked_bank
        : tracked_bank)));

    a_index_data :
    assert property (@(posedge i_clk) !started_r || tracked_bank != 1'(bank)
        || u_model.index_tracked_r[2] == '0 || (
        u_model.index_data_r[1] == u_real.g_index[bank].u_bank.g_flops.rdata_r
        && u_real.first_bank_r[2] == (u_model.index_tracked_r[2] == 2'b10 ? !tracked_bank
        : tracked_bank)));
  end

  a_index_control :
  assert property (@(posedge i_clk) !started_r || (u_model.index_tracked_r[0] != 2'b11
      && u_model.index_tracked_r[1] != 2'b11 && u_model.index_tracked_r[2] != 2'b11
      && (u_model.index_tracked_r[1] == '0 || u_model.index_data_r[0] == u_model.index_data_r[1])));

endmodule

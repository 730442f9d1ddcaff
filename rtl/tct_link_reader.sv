// Link release reader

module tct_link_reader
  import tct_pkg::*;
#(
    parameter bit HODO = 1'b0,
    parameter int VALUE_W = E_W,
    parameter int TAG_W = 7,
    parameter int READS = 8,
    localparam int TAG_SLOTS = 2 * READS,
    localparam int WIDTH = 1 + CH_W + VALUE_W,
    localparam int PTR_W = $clog2(LINK_BUF_DEPTH) + 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_rel_valid,
    input  logic    [      TAG_W-1:0]            i_rel_tag,
    output logic                                 o_second,
    input  logic    [      READS-1:0][WIDTH-1:0] i_data,
    input  logic    [  TAG_SLOTS-1:0]            i_tag_valid,
    input  logic    [  TAG_SLOTS-1:0][TAG_W-1:0] i_tag,
    output logic    [      PTR_W-1:0]            o_advance,
    output energy_t [CH_PER_LINK-1:0]            o_energy,
    output logic    [    NUM_AUX-1:0][RAW_W-1:0] o_aux_nxt
);

  localparam int AUX_LINE_W = $clog2(NUM_AUX);

  typedef struct packed {
    logic               aux;
    logic [CH_W-1:0]    channel;
    logic [VALUE_W-1:0] value;
  } entry_t;

  logic    [            1:0]            rel_r;
  logic    [  TAG_SLOTS-1:0]            match_r;
  logic    [      READS-1:0]            read_match;
  entry_t  [      READS-1:0]            read_r;
  logic    [      PTR_W-1:0]            advance;
  energy_t [CH_PER_LINK-1:0]            place_energy;
  logic    [    NUM_AUX-1:0][RAW_W-1:0] place_aux;
  energy_t [CH_PER_LINK-1:0]            part_energy_r;
  logic    [    NUM_AUX-1:0][RAW_W-1:0] part_aux_r;
  energy_t [CH_PER_LINK-1:0]            energy_r;

  // Track the two cycles of the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_r <= '0;
    end else begin
      rel_r <= {rel_r[0], i_rel_valid};
    end
  end

  assign o_second = rel_r[0];

  // Find the entries of the released frame among the tags at the head, and keep the matches for
  // both halves of the data read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else if (i_rel_valid) begin
      for (int slot = 0; slot < TAG_SLOTS; slot++) begin
        match_r[slot] <= i_tag_valid[slot] && (i_tag[slot] == i_rel_tag);
      end
    end
  end

  // Count them, as they form the head of the buffer
  always_comb begin
    advance = '0;
    for (int slot = 0; slot < TAG_SLOTS; slot++) begin
      advance = advance + PTR_W'(match_r[slot]);
    end
  end

  assign o_advance = rel_r[0] ? advance : '0;

  // Register each half of the entries, and select its matches
  always_ff @(posedge i_clk) begin
    read_r <= i_data;
  end

  always_comb begin
    read_match = '0;
    if (rel_r[0]) begin
      read_match = match_r[READS-1:0];
    end else if (rel_r[1]) begin
      read_match = match_r[TAG_SLOTS-1:READS];
    end
  end

  // Place each energy at its channel and each aux value at its line
  always_comb begin
    place_energy = '0;
    place_aux = '0;
    for (int slot = 0; slot < READS; slot++) begin
      for (int channel = 0; channel < CH_PER_LINK; channel++) begin
        if (read_match[slot] && !read_r[slot].aux && (read_r[slot].channel == CH_W'(channel))) begin
          place_energy[channel] = place_energy[channel] | E_W'(read_r[slot].value);
        end
      end
      for (int line = 0; line < NUM_AUX; line++) begin
        if (HODO && read_match[slot] && read_r[slot].aux
            && (read_r[slot].channel[AUX_LINE_W-1:0] == AUX_LINE_W'(line))) begin
          place_aux[line] = place_aux[line] | RAW_W'(read_r[slot].value);
        end
      end
    end
  end

  // Join the halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_energy_r <= '0;
      part_aux_r <= '0;
      energy_r <= '0;
    end else begin
      if (rel_r[0]) begin
        part_energy_r <= place_energy;
        part_aux_r <= place_aux;
      end
      if (rel_r[1]) begin
        energy_r <= part_energy_r | place_energy;
      end
    end
  end

  assign o_energy  = energy_r;
  assign o_aux_nxt = part_aux_r | place_aux;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The released frame's entries form the head of the buffer, so the second half only holds
  // entries of the frame when the first half is all of it
  a_second_after_first :
  assert property (rel_r[0] && (match_r[TAG_SLOTS-1:READS] != '0) |-> &match_r[READS-1:0]);

  // Duplicates were dropped at the checker, so a channel or line takes at most one entry
  for (genvar channel = 0; channel < CH_PER_LINK + NUM_AUX; channel++) begin : g_once
    logic [READS-1:0] takes;
    always_comb begin
      for (int slot = 0; slot < READS; slot++) begin
        takes[slot] = read_match[slot] && (channel < CH_PER_LINK ? !read_r[slot].aux
            && (read_r[slot].channel == CH_W'(channel)) : read_r[slot].aux
            && (read_r[slot].channel == CH_W'(channel - CH_PER_LINK)));
      end
    end

    a_taken_once :
    assert property ($onehot0(takes));
  end

  a_release_spacing :
  assert property (i_rel_valid |-> !rel_r[0]);

  a_read_known :
  assert property (!$isunknown({rel_r, match_r}));
`endif

endmodule

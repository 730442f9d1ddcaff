// Seed best hit in time

module tct_seed_time
  import tct_pkg::*;
#(
    localparam int SLOT_W = $clog2(HISTORY_FRAMES)
) (
    input  logic                         i_clk,
    input  energy_t [HISTORY_FRAMES-1:0] i_energy,
    input  logic    [HISTORY_FRAMES-1:0] i_mask,
    input  logic    [HISTORY_FRAMES-1:0] i_cand,
    output energy_t                      o_energy,
    output logic    [        SLOT_W-1:0] o_slot,
    output logic                         o_cand
);

  localparam int GROUP_SIZE = 3;
  localparam int GROUPS = HISTORY_FRAMES / GROUP_SIZE;
  localparam int MEMBER_W = $clog2(GROUP_SIZE);

  energy_t [HISTORY_FRAMES-1:0] masked;
  energy_t [GROUPS-1:0] group_energy_nxt;
  logic [GROUPS-1:0][MEMBER_W-1:0] group_member_nxt;
  logic [GROUPS-1:0] group_cand_nxt;
  energy_t [GROUPS-1:0] group_energy_r;
  logic [GROUPS-1:0][MEMBER_W-1:0] group_member_r;
  logic [GROUPS-1:0] group_cand_r;
  logic [GROUPS-1:0] group_win;
  energy_t energy_nxt;
  logic [SLOT_W-1:0] slot_nxt;
  logic cand_nxt;

  if (GROUPS * GROUP_SIZE != HISTORY_FRAMES) begin : g_size_check
    $error(
        "tct_seed_time: HISTORY_FRAMES %0d is not a multiple of %0d", HISTORY_FRAMES, GROUP_SIZE
    );
  end

  // Drop hits outside the window
  for (genvar slot = 0; slot < HISTORY_FRAMES; slot++) begin : g_mask
    assign masked[slot] = i_mask[slot] ? i_energy[slot] : '0;
  end

  // Pick the best slot of each group
  // Slot numbers grow with frame age, so on equal energy the higher slot wins.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [GROUP_SIZE-1:0] member_win;

    always_comb begin
      for (int member = 0; member < GROUP_SIZE; member++) begin
        member_win[member] = 1'b1;
        for (int other = 0; other < GROUP_SIZE; other++) begin
          if (other < member) begin
            member_win[member] &= masked[group*GROUP_SIZE+member] >= masked[group*GROUP_SIZE+other];
          end else if (other > member) begin
            member_win[member] &= masked[group*GROUP_SIZE+member] > masked[group*GROUP_SIZE+other];
          end
        end
      end
    end

    always_comb begin
      group_energy_nxt[group] = '0;
      group_member_nxt[group] = '0;
      group_cand_nxt[group]   = 1'b0;
      for (int member = 0; member < GROUP_SIZE; member++) begin
        if (member_win[member]) begin
          group_energy_nxt[group] |= masked[group*GROUP_SIZE+member];
          group_member_nxt[group] |= MEMBER_W'(member);
          group_cand_nxt[group] |= i_cand[group*GROUP_SIZE+member];
        end
      end
    end
  end

  // Register group winners
  always_ff @(posedge i_clk) begin
    group_energy_r <= group_energy_nxt;
    group_member_r <= group_member_nxt;
    group_cand_r   <= group_cand_nxt;
  end

  // Pick the best group
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_win[group] = 1'b1;
      for (int other = 0; other < GROUPS; other++) begin
        if (other < group) begin
          group_win[group] &= group_energy_r[group] >= group_energy_r[other];
        end else if (other > group) begin
          group_win[group] &= group_energy_r[group] > group_energy_r[other];
        end
      end
    end

    energy_nxt = '0;
    slot_nxt   = '0;
    cand_nxt   = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_win[group]) begin
        energy_nxt |= group_energy_r[group];
        slot_nxt |= SLOT_W'(group * GROUP_SIZE) + SLOT_W'(group_member_r[group]);
        cand_nxt |= group_cand_r[group];
      end
    end
  end

  // Register the best hit
  always_ff @(posedge i_clk) begin
    o_energy <= energy_nxt;
    o_slot   <= slot_nxt;
    o_cand   <= cand_nxt;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Exactly one winner per group and overall
  for (genvar group = 0; group < GROUPS; group++) begin : g_group_check
    a_one_member :
    assert property (!$isunknown(masked) |-> $onehot(g_group[group].member_win));
  end

  a_one_group :
  assert property (!$isunknown(group_energy_r) |-> $onehot(group_win));
`endif

endmodule

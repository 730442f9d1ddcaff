// Seed hit history

module tct_seed_history
  import tct_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_rel_valid,
    input  frame_t                                       i_rel_frame,
    input  energy_t [     NUM_XTALS-1:0]                 i_rel_energy,
    input  logic                                         i_rel_err,
    input  logic                                         i_top,
    output energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0] o_energy,
    output frame_t  [HISTORY_FRAMES-1:0]                 o_slot_frame,
    output logic    [HISTORY_FRAMES-1:0]                 o_slot_valid,
    output logic    [HISTORY_FRAMES-1:0]                 o_slot_err
);

  energy_t [HALF_XTALS-1:0] rel_top;
  energy_t [HALF_XTALS-1:0] rel_bottom;
  energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0] top_r;
  energy_t [HISTORY_FRAMES-1:0][HALF_XTALS-1:0] bottom_r;
  frame_t [HISTORY_FRAMES-2:0] slot_frame_r;
  logic [HISTORY_FRAMES-2:0] slot_valid_r;
  logic [HISTORY_FRAMES-2:0] slot_err_r;

  // Split the map into half positions
  for (genvar col = 0; col < COLS; col++) begin : g_col
    for (genvar row = 0; row < HALF_ROWS; row++) begin : g_row
      assign rel_bottom[col*HALF_ROWS+row] = i_rel_energy[col*ROWS+row];
      assign rel_top[col*HALF_ROWS+row]    = i_rel_energy[col*ROWS+HALF_ROWS+row];
    end
  end

  // Shift energies at every release
  always_ff @(posedge i_clk) begin
    if (i_rel_valid) begin
      top_r <= {top_r[HISTORY_FRAMES-2:0], rel_top};
      bottom_r <= {bottom_r[HISTORY_FRAMES-2:0], rel_bottom};
      slot_frame_r <= {slot_frame_r[HISTORY_FRAMES-3:0], i_rel_frame};
      slot_err_r <= {slot_err_r[HISTORY_FRAMES-3:0], i_rel_err};
    end
  end

  // Mark slots filled since reset
  // The oldest slot needs no frame state, because a release moves it out of every window.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else if (i_rel_valid) begin
      slot_valid_r <= {slot_valid_r[HISTORY_FRAMES-3:0], 1'b1};
    end
  end

  // Read one half
  assign o_energy = i_top ? top_r : bottom_r;

  // Show the slots as they stand after a release of i_rel_frame
  assign o_slot_frame = {slot_frame_r, i_rel_frame};
  assign o_slot_valid = {slot_valid_r, 1'b1};
  assign o_slot_err = {slot_err_r, i_rel_err};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Slots fill from the newest end
  a_valid_contiguous :
  assert property ((slot_valid_r & (slot_valid_r + 1'b1)) == '0);

  // Stored frames are distinct
  for (genvar slot = 1; slot < HISTORY_FRAMES - 1; slot++) begin : g_order
    a_frame_order :
    assert property (slot_valid_r[slot] |-> slot_frame_r[slot] != slot_frame_r[slot-1]);
  end
`endif

endmodule

// Commit proof covers

module tct_commit_cover
  import tct_pkg::*;
(
    input logic                     i_clk,
    input logic                     started_r,
    input logic                     i_rst_n,
    input logic                     i_psel,
    input logic                     i_penable,
    input logic                     i_pwrite,
    input logic    [APB_ADDR_W-1:0] i_paddr,
    input logic    [APB_DATA_W-1:0] i_pwdata,
    input frame_t                   i_sync_frame,
    input logic                     i_sync,
    input logic                     i_release,
    input logic                     unit_rel_valid_r,
    input logic                     takes_new,
    input frame_t                   candidate,
    input frame_t                   model_frame_r,
    input energy_t                  threshold_r,
    input energy_t                  new_threshold_r,
    input logic    [       K_W-1:0] window_r,
    input logic    [       K_W-1:0] new_window_r
);

  localparam int SCRIPT_END = 8;

  logic [3:0] cycle_r;
  logic [APB_ADDR_W-1:0] script_addr;

  // Count the cycles of the bus script
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else if (cycle_r != 4'(SCRIPT_END)) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  always_comb begin
    unique case (cycle_r)
      4'd1, 4'd2: script_addr = REG_SEED_THRESHOLD;
      4'd3, 4'd4: script_addr = REG_HIT_WINDOW;
      default: script_addr = REG_COMMIT;
    endcase
  end

  // Steer the run to the switch
  // Keep every input but the written values and the skips fixed, because the switch lies more
  // than 150 cycles deep and a free bus slows every step of the search.
  assume property (@(posedge i_clk) i_sync && i_release && i_sync_frame == '0);

  assume property (@(posedge i_clk) i_psel == (cycle_r >= 4'd1 && cycle_r <= 4'd6)
      && i_penable == (cycle_r == 4'd2 || cycle_r == 4'd4 || cycle_r == 4'd6)
      && i_pwrite && i_paddr == script_addr);

  assume property (@(posedge i_clk) script_addr != REG_COMMIT || i_pwdata == 32'd1);

  // The seed finder takes a changed configuration at the switch
  c_switch :
  cover property (@(posedge i_clk) started_r && unit_rel_valid_r && takes_new
      && new_threshold_r != threshold_r && new_window_r != window_r);

  // The seed finder switches at frame C itself, and after C when releases skip it
  c_switch_at_frame :
  cover property (@(posedge i_clk) started_r && unit_rel_valid_r && takes_new
      && candidate == model_frame_r);

  c_switch_after_skip :
  cover property (@(posedge i_clk) started_r && unit_rel_valid_r && takes_new
      && candidate != model_frame_r);

endmodule

bind tct_commit_check tct_commit_cover u_cover (
    .i_clk           (i_clk),
    .started_r       (started_r),
    .i_rst_n         (i_rst_n),
    .i_psel          (i_psel),
    .i_penable       (i_penable),
    .i_pwrite        (i_pwrite),
    .i_paddr         (i_paddr),
    .i_pwdata        (i_pwdata),
    .i_sync_frame    (i_sync_frame),
    .i_sync          (i_sync),
    .i_release       (i_release),
    .unit_rel_valid_r(unit_rel_valid_r),
    .takes_new       (takes_new),
    .candidate       (candidate),
    .model_frame_r   (model_frame_r),
    .threshold_r     (threshold_r),
    .new_threshold_r (new_threshold_r),
    .window_r        (window_r),
    .new_window_r    (new_window_r)
);

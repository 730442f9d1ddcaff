// Multiplicity window sums

module tct_mult_calib_window
  import tct_pkg::*;
#(
    parameter int COUNT_W = 3
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Stage 1, the frame and its window
    input  frame_t                     i_frame,
    input  logic   [MULT_WINDOW_W-1:0] i_window,
    // Stage 2, the counts of the whole frame
    input  logic                       i_valid,
    input  frame_t                     i_write_frame,
    input  logic   [      COUNT_W-1:0] i_top_count,
    input  logic   [      COUNT_W-1:0] i_bottom_count,
    // Stage 3
    output logic   [  MULT_HALF_W-1:0] o_top_sum,
    output logic   [  MULT_HALF_W-1:0] o_bottom_sum
);

  localparam int MULT_FRAMES = 16;
  localparam int MULT_SLOT_W = $clog2(MULT_FRAMES);
  localparam int MULT_TAG_W = FRAME_W - MULT_SLOT_W;

  logic [MULT_FRAMES-1:1]                 k2_recent_r;
  logic [MULT_FRAMES-1:0]                 hist_valid_r;
  logic [MULT_FRAMES-1:0][MULT_TAG_W-1:0] hist_tag_r;
  logic [ MULT_TAG_W-1:0]                 frame_upper;
  logic [ MULT_TAG_W-1:0]                 frame_upper_before;
  logic [MULT_FRAMES-1:0][   COUNT_W-1:0] hist_top_r;
  logic [MULT_FRAMES-1:0][   COUNT_W-1:0] hist_bottom_r;
  logic [MULT_FRAMES-1:0][   COUNT_W-1:0] k3_top_r;
  logic [MULT_FRAMES-1:0][   COUNT_W-1:0] k3_bottom_r;

  // Find the earlier frames inside the window a stage ahead, to keep the tag compares off the
  // path of the sums
  // An entry sits at its frame modulo 16, so only the upper frame bits are kept and compared,
  // against the upper bits of this frame or of the one 16 frames earlier.
  // The frame itself always counts and the history ends 15 frames back, so windows of 0 and of
  // more than 16 frames act as 1 and 16 without a clamp of their own.
  assign frame_upper = i_frame[FRAME_W-1:MULT_SLOT_W];
  assign frame_upper_before = frame_upper - MULT_TAG_W'(1);

  always_ff @(posedge i_clk) begin
    for (int age = 1; age < MULT_FRAMES; age++) begin
      logic [MULT_SLOT_W-1:0] slot;
      logic                   wrapped;
      slot = i_frame[MULT_SLOT_W-1:0] - MULT_SLOT_W'(age);
      wrapped = i_frame[MULT_SLOT_W-1:0] < MULT_SLOT_W'(age);
      k2_recent_r[age] <= (MULT_WINDOW_W'(age) < i_window) && hist_valid_r[slot]
          && (hist_tag_r[slot] == (wrapped ? frame_upper_before : frame_upper));
    end
  end

  // Take the counts of those frames
  always_ff @(posedge i_clk) begin
    k3_top_r[0]    <= i_top_count;
    k3_bottom_r[0] <= i_bottom_count;
    for (int age = 1; age < MULT_FRAMES; age++) begin
      logic [MULT_SLOT_W-1:0] slot;
      slot = i_write_frame[MULT_SLOT_W-1:0] - MULT_SLOT_W'(age);
      k3_top_r[age]    <= k2_recent_r[age] ? hist_top_r[slot] : '0;
      k3_bottom_r[age] <= k2_recent_r[age] ? hist_bottom_r[slot] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
    end else if (i_valid) begin
      hist_valid_r[i_write_frame[MULT_SLOT_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      hist_tag_r[i_write_frame[MULT_SLOT_W-1:0]]    <= i_write_frame[FRAME_W-1:MULT_SLOT_W];
      hist_top_r[i_write_frame[MULT_SLOT_W-1:0]]    <= i_top_count;
      hist_bottom_r[i_write_frame[MULT_SLOT_W-1:0]] <= i_bottom_count;
    end
  end

  // Stage 3, window sums
  always_comb begin
    o_top_sum    = '0;
    o_bottom_sum = '0;
    for (int age = 0; age < MULT_FRAMES; age++) begin
      o_top_sum    = o_top_sum + MULT_HALF_W'(k3_top_r[age]);
      o_bottom_sum = o_bottom_sum + MULT_HALF_W'(k3_bottom_r[age]);
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The frame itself always counts, and its counts sit in the history a cycle later
  a_own_frame_counted :
  assert property (i_valid |=> (k3_top_r[0] == $past(
      i_top_count
  )) && (k3_bottom_r[0] == $past(
      i_bottom_count
  )));

  a_frame_kept :
  assert property (i_valid |=> hist_valid_r[$past(
      i_write_frame[MULT_SLOT_W-1:0]
  )] && (hist_tag_r[$past(
      i_write_frame[MULT_SLOT_W-1:0]
  )] == $past(
      i_write_frame[FRAME_W-1:MULT_SLOT_W]
  )));
`endif

endmodule

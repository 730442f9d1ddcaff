// Cosmic coincidence

module tct_mult_calib_cosmic
  import tct_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Stage 1 of the release side
    input  logic                         i_valid,
    input  frame_t                       i_frame,
    input  logic                         i_top_pass,
    input  logic                         i_bottom_pass,
    input  logic                         i_top_enable,
    input  logic                         i_bottom_enable,
    input  logic   [COSMIC_WINDOW_W-1:0] i_window,
    // Stage 2
    output logic                         o_cosmic,
    output logic                         o_top_pass,
    output logic                         o_bottom_pass
);

  localparam int COSMIC_MAX = 256;

  frame_t                       top_age;
  frame_t                       bottom_age;
  logic                         last_top_valid_r;
  frame_t                       last_top_frame_r;
  logic                         last_bottom_valid_r;
  frame_t                       last_bottom_frame_r;

  logic                         r2_top_pass_r;
  logic                         r2_bottom_pass_r;
  logic                         r2_top_enable_r;
  logic                         r2_bottom_enable_r;
  logic   [COSMIC_WINDOW_W-1:0] r2_window_r;
  logic                         r2_top_known_r;
  logic                         r2_bottom_known_r;
  frame_t                       r2_top_age_r;
  frame_t                       r2_bottom_age_r;
  logic                         recent_top;
  logic                         recent_bottom;

  // Keep the last frame in which each cosmic line passed
  // An entry older than the largest window is dropped, so the 16-bit frame difference never wraps.
  assign top_age    = i_frame - last_top_frame_r;
  assign bottom_age = i_frame - last_bottom_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_top_valid_r    <= 1'b0;
      last_top_frame_r    <= '0;
      last_bottom_valid_r <= 1'b0;
      last_bottom_frame_r <= '0;
    end else if (i_valid) begin
      if (i_top_pass) begin
        last_top_valid_r <= 1'b1;
        last_top_frame_r <= i_frame;
      end else if (top_age > FRAME_W'(COSMIC_MAX)) begin
        last_top_valid_r <= 1'b0;
      end
      if (i_bottom_pass) begin
        last_bottom_valid_r <= 1'b1;
        last_bottom_frame_r <= i_frame;
      end else if (bottom_age > FRAME_W'(COSMIC_MAX)) begin
        last_bottom_valid_r <= 1'b0;
      end
    end
  end

  // Stage 2, coincidence within the window
  always_ff @(posedge i_clk) begin
    r2_top_pass_r      <= i_top_pass;
    r2_bottom_pass_r   <= i_bottom_pass;
    r2_top_enable_r    <= i_top_enable;
    r2_bottom_enable_r <= i_bottom_enable;
    r2_window_r        <= i_window;
    r2_top_known_r     <= last_top_valid_r;
    r2_bottom_known_r  <= last_bottom_valid_r;
    r2_top_age_r       <= top_age;
    r2_bottom_age_r    <= bottom_age;
  end

  assign recent_top = r2_top_known_r && (r2_top_age_r <= FRAME_W'(r2_window_r));
  assign recent_bottom = r2_bottom_known_r && (r2_bottom_age_r <= FRAME_W'(r2_window_r));

  always_comb begin
    unique case ({
      r2_top_enable_r, r2_bottom_enable_r
    })
      2'b11:
      o_cosmic = (r2_top_pass_r && r2_bottom_pass_r) || (r2_top_pass_r && recent_bottom)
          || (r2_bottom_pass_r && recent_top);
      2'b10: o_cosmic = r2_top_pass_r;
      2'b01: o_cosmic = r2_bottom_pass_r;
      default: o_cosmic = 1'b0;
    endcase
  end

  assign o_top_pass    = r2_top_pass_r;
  assign o_bottom_pass = r2_bottom_pass_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // A passing line is kept with its frame
  a_top_pass_kept :
  assert property (i_valid && i_top_pass |=> last_top_valid_r && (last_top_frame_r == $past(
      i_frame
  )));

  a_bottom_pass_kept :
  assert property (i_valid && i_bottom_pass |=> last_bottom_valid_r
      && (last_bottom_frame_r == $past(
      i_frame
  )));

  a_cosmic_needs_enable :
  assert property (o_cosmic |-> r2_top_enable_r || r2_bottom_enable_r);
`endif

endmodule

// Seed separation checks

module tct_seed_sva
  import tct_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_rel_valid,
    input frame_t                  window_k,
    input logic                    o_valid,
    input frame_t                  o_frame,
    input logic                    o_top,
    input logic   [HALF_XTALS-1:0] o_seed
);

  localparam int STAGES = 6;
  localparam int SPAN = 2 * (K_MAX + ALIGN_DELAY_MAX - ALIGN_DELAY_MIN + 1);

  logic [   K_W-1:0]          k_r;
  logic [STAGES-1:0][K_W-1:0] k_pipe_r;
  logic [   K_W-1:0]          out_k;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Carry the window of each evaluation to its output
  always_ff @(posedge i_clk) begin
    if (i_rel_valid) begin
      k_r <= K_W'(window_k);
    end
    k_pipe_r <= {k_pipe_r[STAGES-2:0], k_r};
  end

  assign out_k = o_top ? k_pipe_r[STAGES-3] : k_pipe_r[STAGES-2];

  // Mark the 3x3 neighbourhood of a seed map within a half
  function automatic logic [HALF_XTALS-1:0] spread(input logic [HALF_XTALS-1:0] seeds);
    logic [HALF_XTALS-1:0] area;
    area = '0;
    for (int col = 0; col < COLS; col++) begin
      for (int row = 0; row < HALF_ROWS; row++) begin
        for (int dc = -1; dc <= 1; dc++) begin
          for (int dr = -1; dr <= 1; dr++) begin
            if (col + dc >= 0 && col + dc < COLS && row + dr >= 0 && row + dr < HALF_ROWS
                && seeds[(col+dc)*HALF_ROWS+row+dr]) begin
              area[col*HALF_ROWS+row] = 1'b1;
            end
          end
        end
      end
    end
    return area;
  endfunction

  function automatic logic crowded(input logic [HALF_XTALS-1:0] seeds);
    for (int pos = 0; pos < HALF_XTALS; pos++) begin
      if (seeds[pos] && ((spread(HALF_XTALS'(1) << pos) & seeds) != (HALF_XTALS'(1) << pos))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic near(input frame_t frame, input frame_t earlier, input int k_now,
                                input int k_then);
    frame_t distance;
    distance = frame - earlier;
    return distance <= FRAME_W'(k_now) && distance <= FRAME_W'(k_then);
  endfunction

  // No two seeds of one frame share a 3x3 window
  a_apart_in_space :
  assert property (o_valid |-> !crowded(o_seed));

  // No seed lies in the space-time window of a seed of an earlier frame
  // Keep this property to the team simulator, because the open-source simulator of this
  // flow takes no property local variable across this delay
`ifndef VERILATOR
  property p_apart_in_time;
    logic [HALF_XTALS-1:0] seeds
    ;
    frame_t frame
    ;
    logic top
    ;
    int k;
    (o_valid,
    seeds = o_seed
    ,
    frame = o_frame
    ,
    top = o_top
    ,
    k = out_k
    ) |-> ##1 (!(o_valid && o_top == top && near(
        o_frame, frame, out_k, k
    ) && ((spread(
        seeds
    ) & o_seed) != '0))) [* SPAN];
  endproperty

  a_apart_in_time :
  assert property (p_apart_in_time);
`endif

endmodule

bind tct_seed tct_seed_sva u_seed_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_rel_valid(i_rel_valid),
    .window_k   (window_k),
    .o_valid    (o_valid),
    .o_frame    (o_frame),
    .o_top      (o_top),
    .o_seed     (o_seed)
);

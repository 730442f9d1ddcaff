// Readout gather checks

module tct_readout_gather_sva
  import tct_pkg::*;
  import tct_readout_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      o_frame_valid,
    input frame_t                    o_frame,
    input logic    [FRAME_WORDS-1:0] o_word_valid,
    input record_t [FRAME_WORDS-1:0] o_word
);

  logic                                         seen_r;
  frame_t                                       last_r;
  frame_t                                       frame_step;
  logic   [  SINGLE_BASE-1:0]                   cluster_word_right;
  logic   [2*NUM_SINGLES-1:0]                   single_word_right;
  logic   [              1:0][MAX_CLUSTERS-1:0] cluster_whole;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Check each cluster, position, polar and singles word against its place and frame
  for (genvar place = 0; place < SINGLE_BASE; place++) begin : g_cluster_place
    localparam int KIND = (place % HALF_WORDS) % CLUSTER_WORDS;

    if (KIND == 0) begin : g_cluster
      assign cluster_word_right[place] = !o_word_valid[place]
          || (o_word[place][63:55] == TYPE_CLUSTER && o_word[place][29:14] == o_frame);
    end else if (KIND == 1) begin : g_position
      assign cluster_word_right[place] = !o_word_valid[place]
          || o_word[place][63:55] == TYPE_POSITION;
    end else begin : g_polar
      assign cluster_word_right[place] = !o_word_valid[place] || o_word[place][63:55] == TYPE_POLAR;
    end
  end

  for (genvar unit = 0; unit < 2 * NUM_SINGLES; unit++) begin : g_single_place
    assign single_word_right[unit] = !o_word_valid[SINGLE_BASE+unit]
        || (o_word[SINGLE_BASE+unit][63:55] == TYPE_SINGLE
        && o_word[SINGLE_BASE+unit][15:0] == o_frame);
  end

  // Check that clusters come with their position and polar words, packed from slot 0
  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_slot
      localparam int PLACE = HALF_WORDS * half + CLUSTER_WORDS * slot;

      if (slot + 1 < MAX_CLUSTERS) begin : g_next
        assign cluster_whole[half][slot] = o_word_valid[PLACE+:CLUSTER_WORDS] == '0
            ? o_word_valid[PLACE+CLUSTER_WORDS] == 1'b0
            : o_word_valid[PLACE+:CLUSTER_WORDS] == '1;
      end else begin : g_last
        assign cluster_whole[half][slot] = o_word_valid[PLACE+:CLUSTER_WORDS] == '0
            || o_word_valid[PLACE+:CLUSTER_WORDS] == '1;
      end
    end
  end

  // Track the frames passed on
  assign frame_step = o_frame - last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else if (o_frame_valid) begin
      seen_r <= 1'b1;
      last_r <= o_frame;
    end
  end

  // Every word passed on is a record of its frame at its place
  a_words_right :
  assert property (o_frame_valid |-> &cluster_word_right && &single_word_right && &cluster_whole);

  // Frames are passed on in order, each once
  a_frames_in_order :
  assert property (o_frame_valid && seen_r |-> frame_step != '0 && !frame_step[FRAME_W-1]);

endmodule

bind tct_readout_gather tct_readout_gather_sva u_gather_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_frame_valid(o_frame_valid),
    .o_frame      (o_frame),
    .o_word_valid (o_word_valid),
    .o_word       (o_word)
);

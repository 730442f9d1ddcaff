// Readout proof records
package tct_readout_check_pkg;

  import tct_pkg::*;
  import tct_readout_pkg::*;

  // Cycles from a frame request to the gather's output
  localparam int GATHER_LATENCY = RAM_READ_LATENCY + 2;

  localparam int KEY_W = FRAME_W + 5;

  // Build records from their frame and place, so that each one can be told apart
  function automatic record_t make_cluster(input frame_t frame, input logic top,
                                           input logic [1:0] slot);
    record_t word;
    word = '0;
    word[63:55] = TYPE_CLUSTER;
    word[41] = !top;
    word[33:32] = slot;
    word[29:14] = frame;
    return word;
  endfunction

  function automatic record_t make_single(input frame_t frame, input logic top);
    record_t word;
    word = '0;
    word[63:55] = TYPE_SINGLE;
    word[51] = top;
    word[15:0] = frame;
    return word;
  endfunction

  // Give the record that belongs at a place of a frame's gathered words
  function automatic record_t place_word(input frame_t frame, input int place);
    logic top;
    if (place < SINGLE_BASE) begin
      top = place < HALF_WORDS;
      unique case ((place % HALF_WORDS) % CLUSTER_WORDS)
        0: return make_cluster(frame, top, 2'((place % HALF_WORDS) / CLUSTER_WORDS));
        1: return {TYPE_POSITION, 55'd0};
        default: return {TYPE_POLAR, 55'd0};
      endcase
    end
    return make_single(frame, (place - SINGLE_BASE) % 2 == 0);
  endfunction

  // Place of a cluster or single record among the gathered words
  function automatic int cluster_place(input logic top, input logic [1:0] slot);
    return (top ? 0 : HALF_WORDS) + CLUSTER_WORDS * int'(slot);
  endfunction

  function automatic int single_place(input logic top);
    return SINGLE_BASE + (top ? 0 : 1);
  endfunction

  // Order key: frame, then top clusters, bottom clusters and singles, top before bottom
  function automatic logic [KEY_W-1:0] record_order(input record_t word);
    if (word[63:55] == TYPE_CLUSTER) begin
      return {word[29:14], 1'b0, word[41], 1'b0, word[33:32]};
    end
    return {word[15:0], 1'b1, 3'b000, !word[51]};
  endfunction

  // Bits that tell records apart: type, half, slot and both frame fields
  localparam int IDENTITY_W = TYPE_W + 1 + 1 + 2 + 30;

  function automatic logic [IDENTITY_W-1:0] identity_bits(input record_t word);
    return {word[63:55], word[51], word[41], word[33:32], word[29:0]};
  endfunction

  function automatic record_t identity_word(input logic [IDENTITY_W-1:0] bits);
    record_t word;
    word = '0;
    {word[63:55], word[51], word[41], word[33:32], word[29:0]} = bits;
    return word;
  endfunction

endpackage

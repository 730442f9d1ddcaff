// Readout event checks

module tct_readout_sva
  import tct_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        o_axis_tvalid,
    input logic [63:0] o_axis_tdata,
    input logic        i_axis_tready
);

  localparam int KEY_W = FRAME_W + 1 + 1 + COL_W + ROW_W;

  logic               beat;
  logic               is_header;
  logic               is_trailer;
  logic               is_record;
  frame_t             record_frame;
  logic   [KEY_W-1:0] record_key;
  logic               in_event_r;
  logic               keyed_r;
  frame_t             event_frame_r;
  logic   [      7:0] before_r;
  logic   [      7:0] after_r;
  logic   [KEY_W-1:0] last_key_r;
  frame_t             window_offset;
  frame_t             key_step;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Order records as the ring holds them within a frame
  function automatic logic [KEY_W-1:0] record_order(input logic [63:0] word);
    if (word[63:55] == TYPE_CLUSTER) begin
      return {word[29:14], 1'b0, word[41], word[37:32] ^ 6'h20, word[41:38]};
    end
    return {word[15:0], 1'b1, 1'b0, COL_W'(word[54:52]), ROW_W'(!word[51])};
  endfunction

  assign beat = o_axis_tvalid && i_axis_tready;
  assign is_header = beat && o_axis_tdata[63:55] == TYPE_HEADER;
  assign is_trailer = beat && o_axis_tdata[63:55] == TYPE_TRAILER;
  assign is_record = beat && (o_axis_tdata[63:55] == TYPE_CLUSTER
      || o_axis_tdata[63:55] == TYPE_SINGLE);
  assign record_frame = (o_axis_tdata[63:55] == TYPE_CLUSTER) ? o_axis_tdata[29:14]
      : o_axis_tdata[15:0];
  assign record_key = record_order(o_axis_tdata);
  assign window_offset = record_frame - (event_frame_r - FRAME_W'(before_r));
  assign key_step = record_frame - last_key_r[KEY_W-1-:FRAME_W];

  // Track the event being sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_event_r <= 1'b0;
      keyed_r <= 1'b0;
    end else if (is_header) begin
      in_event_r <= 1'b1;
      keyed_r <= 1'b0;
      event_frame_r <= o_axis_tdata[31:16];
      before_r <= o_axis_tdata[15:8];
      after_r <= o_axis_tdata[7:0];
    end else if (is_trailer) begin
      in_event_r <= 1'b0;
    end else if (is_record) begin
      keyed_r <= 1'b1;
      last_key_r <= record_key;
    end
  end

  // Every record lies in the window of its event
  a_record_in_window :
  assert property (is_record |-> in_event_r
      && window_offset <= FRAME_W'(before_r) + FRAME_W'(after_r));

  // Records leave in ring order, so each at most once
  a_record_in_order :
  assert property (is_record && keyed_r |-> (key_step == '0)
      ? record_key[KEY_W-FRAME_W-1:0] > last_key_r[KEY_W-FRAME_W-1:0]
      : !key_step[FRAME_W-1]);

endmodule

bind tct_readout tct_readout_sva u_readout_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_axis_tvalid(o_axis_tvalid),
    .o_axis_tdata (o_axis_tdata),
    .i_axis_tready(i_axis_tready)
);

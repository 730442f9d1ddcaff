// L1 accept driver

module tct_tb_accept_driver
  import tct_pkg::*;
  import tct_tb_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  int                 i_cycle,
    input  logic               i_finish,
    input  logic               i_busy,
    input  logic               i_trig_valid,
    input  logic [FRAME_W-1:0] i_trig_frame,
    output logic               o_valid,
    output logic [FRAME_W-1:0] o_frame
);

  accepts_e mode;
  bit loaded = 1'b0;
  int first_frame = 0;
  int last_frame = -1;
  int accept_handle = 0;
  int busy_handle = 0;
  int sent = 0;
  int sent_busy = 0;
  int refused = 0;
  int listed = 0;
  logic last_busy = 1'b0;

  logic file_valid;
  logic [FRAME_W-1:0] file_frame;
  logic loop_valid = 1'b0;
  logic [FRAME_W-1:0] loop_frame = '0;
  logic offer_valid = 1'b0;
  logic [FRAME_W-1:0] offer_frame = '0;

  // Accepts listed in l1a.txt
  tct_tb_pulse_driver #(
      .FILE_NAME("l1a.txt")
  ) u_file (
      .i_clk  (i_clk),
      .i_cycle(i_cycle),
      .o_valid(file_valid),
      .o_frame(file_frame)
  );

  assign o_valid = file_valid | loop_valid;
  assign o_frame = loop_valid ? loop_frame : file_frame;

  // Read the mode and the frames open to busy-gated accepts
  initial begin
    string  text;
    longint value;
    mode = accepts_mode();
    if (mode == ACCEPTS_BUSY) begin
      if (!param_text("ACCEPT_FIRST", text) || !parse_dec(text, value)) begin
        item_fail(ITEM_INPUT, "ACCEPTS BUSY without a decimal ACCEPT_FIRST in params.txt");
      end else first_frame = int'(value);
      if (!param_text("ACCEPT_LAST", text) || !parse_dec(text, value)) begin
        item_fail(ITEM_INPUT, "ACCEPTS BUSY without a decimal ACCEPT_LAST in params.txt");
      end else last_frame = int'(value);
      if (first_frame < 0 || last_frame >= (1 << FRAME_W) || last_frame < first_frame) begin
        item_fail(ITEM_INPUT, $sformatf(
                  "accept frames %0d to %0d do not lie in one turn of the frame counter",
                  first_frame,
                  last_frame
                  ));
      end
      $display("accepts: sent while o_busy is low for frames %0d to %0d", first_frame, last_frame);
    end
    if (mode != ACCEPTS_FILE) begin
      accept_handle = open_record("sent_l1a.txt");
      busy_handle   = open_record("busy_trace.txt");
      if (accept_handle != 0) $fdisplay(accept_handle, "# cycle frame busy");
      if (busy_handle != 0) $fdisplay(busy_handle, "# cycle busy, at every change");
    end
    loaded = 1'b1;
  end

  // Offer the frame whose trigger word left in the cycle
  always @(posedge i_clk) begin
    offer_valid <= 1'b0;
    if (loaded && mode == ACCEPTS_BUSY && i_rst_n === 1'b1 && i_trig_valid === 1'b1) begin
      offer_valid <= int'(i_trig_frame) >= first_frame && int'(i_trig_frame) <= last_frame;
      offer_frame <= i_trig_frame;
    end
  end

  // Send it in the next cycle when o_busy is low in that cycle
  always @(negedge i_clk) begin
    loop_valid = 1'b0;
    if (offer_valid && !i_finish) begin
      if (i_busy === 1'b0) begin
        loop_valid = 1'b1;
        loop_frame = offer_frame;
      end else begin
        refused++;
      end
    end
  end

  // Record every accept the block takes and every change of o_busy
  always @(posedge i_clk) begin
    if (loaded && mode != ACCEPTS_FILE && i_rst_n === 1'b1 && i_cycle >= 0) begin
      if (mode == ACCEPTS_BUSY && file_valid === 1'b1) listed++;
      if (o_valid === 1'b1) begin
        sent++;
        if (i_busy !== 1'b0) sent_busy++;
        if (accept_handle != 0) $fdisplay(accept_handle, "%0d %0d %0d", i_cycle, o_frame, i_busy);
      end
      if (i_busy !== last_busy && busy_handle != 0)
        $fdisplay(busy_handle, "%0d %b", i_cycle, i_busy);
      last_busy <= i_busy;
    end
  end

  always @(posedge i_finish) begin
    if (listed > 0) begin
      item_fail(ITEM_INPUT, $sformatf("l1a.txt lists %0d accepts in a busy-gated run", listed));
    end
    if (mode != ACCEPTS_FILE) begin
      $display("accepts: %0d sent, %0d of them while o_busy was high, %0d offers refused by o_busy",
               sent, sent_busy, refused);
      if (accept_handle != 0) $fclose(accept_handle);
      if (busy_handle != 0) $fclose(busy_handle);
    end
  end

endmodule

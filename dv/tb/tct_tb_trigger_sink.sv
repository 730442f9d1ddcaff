// Trigger supervisor sink

module tct_tb_trigger_sink
  import tct_pkg::*;
  import tct_tb_pkg::*;
(
    input  logic                 i_clk,
    input  int                   i_cycle,
    input  int                   i_run_cycles,
    input  logic                 i_finish,
    input  logic                 i_valid,
    input  logic [  FRAME_W-1:0] i_frame,
    input  logic [TRIG_BITS-1:0] i_word,
    input  logic                 i_late,
    output logic                 o_done
);

  trigger_checker trigger_check;
  bit loaded = 1'b0;

  initial begin
    o_done = 1'b0;
    trigger_check = new();
    @(negedge i_clk);
    trigger_check.load(i_run_cycles);
    loaded = 1'b1;
  end

  // Compare every cycle of the run with the expected words
  always @(posedge i_clk) begin
    if (loaded && i_cycle >= 0) begin
      trigger_check.sample(i_cycle, i_valid, i_frame, i_word, i_late);
      o_done <= trigger_check.done(i_cycle + 1);
    end
  end

  always @(posedge i_finish) begin
    if (loaded) trigger_check.finish();
  end

endmodule

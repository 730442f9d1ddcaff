// Frame-tagged pulse driver

module tct_tb_pulse_driver
  import tct_pkg::*;
  import tct_tb_pkg::*;
#(
    parameter string FILE_NAME = "sync.txt"
) (
    input  logic               i_clk,
    input  int                 i_cycle,
    output logic               o_valid,
    output logic [FRAME_W-1:0] o_frame
);

  text_reader reader;
  pulse_t pulses[$];

  // Load every pulse of the file
  function automatic void load();
    pulse_t pulse;
    longint value;
    while (reader.next()) begin
      if (!reader.expect_fields(2)) continue;
      if (!reader.dec_field(0, value)) continue;
      pulse.cycle = int'(value);
      if (!reader.dec_field(1, value)) continue;
      if (value < 0 || value >= (1 << FRAME_W)) reader.reject("frame is beyond 16 bits");
      pulse.frame = FRAME_W'(value);
      if (pulses.size() > 0 && pulse.cycle <= pulses[$].cycle) begin
        reader.reject("cycles do not increase");
        continue;
      end
      pulses.push_back(pulse);
    end
  endfunction

  initial begin
    o_valid = 1'b0;
    o_frame = '0;
    reader  = new(FILE_NAME);
    load();
    $display("%s: %0d pulses", FILE_NAME, pulses.size());

    forever begin
      @(negedge i_clk);
      o_valid = 1'b0;
      if (pulses.size() > 0 && pulses[0].cycle == i_cycle) begin
        o_valid = 1'b1;
        o_frame = pulses[0].frame;
        void'(pulses.pop_front());
      end else if (pulses.size() > 0 && pulses[0].cycle < i_cycle) begin
        item_fail(ITEM_INPUT, $sformatf(
                  "%s: pulse for cycle %0d lies before the run", FILE_NAME, pulses[0].cycle));
        void'(pulses.pop_front());
      end
    end
  end

endmodule

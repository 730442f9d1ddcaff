// Control outputs after reset

module tct_gate_reset_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_finish,
    input logic i_trig_valid,
    input logic i_trig_late,
    input logic i_axis_tvalid,
    input logic i_axis_tlast,
    input logic i_busy,
    input logic i_irq,
    input logic i_pready,
    input logic i_pslverr
);

  localparam int REPORT_LIMIT = 10;

  logic left_reset = 1'b0;
  int   checked_cycles = 0;
  int   unknown_cycles = 0;

  function automatic string unknown_names();
    string names = "";
    if ($isunknown(i_trig_valid)) names = {names, " o_trig_valid"};
    if ($isunknown(i_trig_late)) names = {names, " o_trig_late"};
    if ($isunknown(i_axis_tvalid)) names = {names, " o_axis_tvalid"};
    if ($isunknown(i_axis_tlast)) names = {names, " o_axis_tlast"};
    if ($isunknown(i_busy)) names = {names, " o_busy"};
    if ($isunknown(i_irq)) names = {names, " o_irq"};
    if ($isunknown(i_pready)) names = {names, " o_pready"};
    if ($isunknown(i_pslverr)) names = {names, " o_pslverr"};
    return names;
  endfunction

  // Check every control output in each cycle after the first reset ends
  always @(posedge i_clk) begin
    string names;
    if (i_rst_n === 1'b1) left_reset <= 1'b1;
    if (left_reset && !i_finish) begin
      checked_cycles++;
      names = unknown_names();
      if (names.len() > 0) begin
        unknown_cycles++;
        if (unknown_cycles <= REPORT_LIMIT) $error("reset check: unknown after reset:%s", names);
      end
    end
  end

  // Report the count at the end of the run
  always @(posedge i_finish) begin
    if (checked_cycles == 0) begin
      $error("reset check: no cycle after reset was checked");
    end else if (unknown_cycles == 0) begin
      $display("reset check: 8 control outputs known in each of %0d cycles after reset",
               checked_cycles);
    end else begin
      $error("reset check: control outputs unknown in %0d of %0d cycles after reset",
             unknown_cycles, checked_cycles);
    end
  end

endmodule

bind tb_top tct_gate_reset_check u_gate_reset_check (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_finish     (finish),
    .i_trig_valid (trig_valid),
    .i_trig_late  (trig_late),
    .i_axis_tvalid(axis_tvalid),
    .i_axis_tlast (axis_tlast),
    .i_busy       (busy),
    .i_irq        (irq),
    .i_pready     (pready),
    .i_pslverr    (pslverr)
);

// Trigger word proof covers

module tct_trig_out_cover (
    input logic i_clk,
    input logic started_r,
    input logic trig_valid,
    input logic trig_late,
    input logic pending_r,
    input logic i_single_valid,
    input logic i_pair_valid,
    input logic i_mc_valid
);

  // Words leave on time through the ring and late past it
  c_on_time :
  cover property (@(posedge i_clk) started_r && trig_valid && !trig_late);

  c_late :
  cover property (@(posedge i_clk) started_r && trig_valid && trig_late);

  // Every source delivers within its frame's gather window
  c_single :
  cover property (@(posedge i_clk) started_r && i_single_valid);

  c_pair :
  cover property (@(posedge i_clk) started_r && i_pair_valid);

  c_mult_calib :
  cover property (@(posedge i_clk) started_r && i_mc_valid);

  // The commit for the sync frame ends
  c_commit_end :
  cover property (@(posedge i_clk) started_r && !pending_r);

endmodule

bind tct_trig_out_check tct_trig_out_cover u_cover (
    .i_clk         (i_clk),
    .started_r     (started_r),
    .trig_valid    (trig_valid),
    .trig_late     (trig_late),
    .pending_r     (pending_r),
    .i_single_valid(i_single_valid),
    .i_pair_valid  (i_pair_valid),
    .i_mc_valid    (i_mc_valid)
);

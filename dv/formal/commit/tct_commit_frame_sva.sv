// Commit frame check

module tct_commit_frame_sva
  import tct_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input frame_t i_rel_next,
    input logic   o_commit_pending,
    input frame_t o_commit_frame
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // The commit frame is 72 frames past the oldest unreleased frame
  a_commit_frame :
  assert property ($rose(
      o_commit_pending
  ) |-> o_commit_frame == $past(
      i_rel_next
  ) + FRAME_W'(COMMIT_LEAD));

endmodule

bind tct_csr tct_commit_frame_sva u_commit_frame_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rel_next      (i_rel_next),
    .o_commit_pending(o_commit_pending),
    .o_commit_frame  (o_commit_frame)
);

# Unbounded proof (smtbmc z3; the harness has no state, so one step decides it)
# of the identities that join the steps of calib.sby, for every 48-bit value:
#   1. the difference is its low half plus 4096 times its signed high half, as
#      tct_calib_split takes it apart for calib.sby;
#   2. the gain is its low byte plus 256 times its high byte, likewise;
#   3. (a + 4096*b)*(c + 256*d) equals (a*c + 4096*b*c) + 256*(a*d + 4096*b*d),
#      the sum that the partial product registers form, for free a, b, c, d.
# With calib.sby these give the energy as the correctly rounded and clamped
# (16*raw - ped*NSAMPLES)*gain for every input. The bases 4096 and 256 enter
# as inputs pinned by assumptions, which only name the constants. z3's
# polynomial normalization decides identity 3, where bit-blasting solvers do
# not. Run time about 2 s.
#
# The cover task (depth 1) reaches split operands with a negative high half and
# a nonzero product of four nonzero parts under the pinned bases.

[tasks]
prove
cover

[options]
timeout 120
prove: mode prove
cover: mode cover
depth 1

[engines]
smtbmc z3

[script]
prove: read_slang tct_calib_split.sv tct_calib_join_check.sv --top tct_calib_join_check
cover: read_slang tct_calib_split.sv tct_calib_join_check.sv tct_calib_join_cover.sv --top tct_calib_join_check
prep -top tct_calib_join_check

[files]
tct_calib_split.sv
tct_calib_join_check.sv
tct_calib_join_cover.sv

# Proves by k-induction, unbounded, for every raw value, pedestal, gain and
# sample count, that:
#   1. the partial product registers hold exactly (16*raw - ped*NSAMPLES) times
#      the low and the high gain byte, computed here in 48-bit arithmetic;
#   2. the energy two cycles later is the reference rounding (half to even, by
#      an explicit remainder) and clamp to 1..8191 of low + 256*high.
# Together these give the correctly rounded energy of (16*raw - ped*NSAMPLES)*gain,
# because gain = low + 256*high. That last identity is not checked by the solver.
# The same proof written against one full product was not decided within nine
# minutes by any of the three SMT solvers.

[options]
mode prove
depth 6

[engines]
smtbmc boolector

[script]
read_slang tct_pkg.sv tct_calib.sv tct_calib_round_ref.sv tct_calib_check.sv --top tct_calib_check
prep -top tct_calib_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_calib.sv
tct_calib_round_ref.sv
tct_calib_check.sv

# Proves by k-induction, unbounded, for every raw value, pedestal, gain and
# sample count, that:
#   1. the difference register holds exactly 16*raw - ped*NSAMPLES of the
#      inputs two cycles earlier, computed here in 48-bit arithmetic;
#   2. each product register holds exactly one half of that register (the low
#      12 bits unsigned, or the rest signed) times one gain byte;
#   3. the partial product registers hold low half + 4096*high half of those
#      products, for the low and the high gain byte;
#   4. the energy three cycles later is the reference rounding (half to even, by
#      an explicit remainder) and clamp to 1..8191 of low + 256*high.
# Together these give the correctly rounded energy of (16*raw - ped*NSAMPLES)*gain,
# because gain = low + 256*high and diff = low half + 4096*high half. Those two
# identities are not checked by the solver. The second alone was not decided
# within 90 seconds by boolector, bitwuzla, yices or abc pdr, and the proof
# written against one full product not within nine minutes.

[options]
mode prove
depth 10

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

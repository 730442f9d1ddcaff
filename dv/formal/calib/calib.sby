# Unbounded proof by k-induction (smtbmc boolector, induction depth 10 cycles)
# that, for every raw value, pedestal, gain and sample count:
#   1. the difference register holds exactly 16*raw - ped*NSAMPLES of the
#      inputs two cycles earlier, computed here in 48-bit arithmetic;
#   2. each product register holds exactly one half of that register (the low
#      12 bits unsigned, or the rest signed) times one gain byte, the halves and
#      bytes taken by tct_calib_split;
#   3. the partial product registers hold low half + 4096*high half of those
#      products, for the low and the high gain byte;
#   4. the energy three cycles later is the reference rounding (half to even, by
#      an explicit remainder) and clamp to 1..8191 of low + 256*high.
# calib_join.sby proves the identities that join these steps: the difference is
# its two halves and the gain its two bytes as tct_calib_split takes them, and
# the split product sums to the full one. Together the two proofs give the
# correctly rounded energy of (16*raw - ped*NSAMPLES)*gain for every input,
# with nothing assumed beyond the widths of the ports. The proof written against
# one full product was not decided within nine minutes. Run time about 18 s.
#
# The cover task (depth 10) reaches a negative difference, a negative high half
# times a nonzero high gain byte, and at the checked energy a tie rounded down
# to even, a tie rounded up to even, a plain round up and both clamps.

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
cover: mode cover
depth 10

[engines]
smtbmc boolector

[script]
prove: read_slang tct_pkg.sv tct_calib.sv tct_calib_split.sv tct_calib_round_ref.sv tct_calib_check.sv --top tct_calib_check
cover: read_slang tct_pkg.sv tct_calib.sv tct_calib_split.sv tct_calib_round_ref.sv tct_calib_check.sv tct_calib_cover.sv --top tct_calib_check
prep -top tct_calib_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_calib.sv
tct_calib_split.sv
tct_calib_round_ref.sv
tct_calib_check.sv
tct_calib_cover.sv

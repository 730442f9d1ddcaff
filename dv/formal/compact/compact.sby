# Unbounded proof by k-induction (smtbmc yices, induction depth 8 cycles).
# The seed map is driven freely, a superset of what the seed finder can emit
# (at most two seeds per half on the 4x4 array), so that overflow is reachable.
# Cluster data is compared at one free position rather than at all eight.
# The monitor clear is held low so that the counters can be followed exactly.

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_compact_merge.sv tct_compact.sv tct_compact_check.sv --top tct_compact_check
prep -top tct_compact_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_compact_merge.sv
../../../rtl/tct_compact.sv
tct_compact_check.sv

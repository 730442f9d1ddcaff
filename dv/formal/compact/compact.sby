# Unbounded proof by k-induction (smtbmc yices, induction depth 8 cycles).
# The seed map is driven freely, a superset of what the seed finder can emit
# (at most two seeds per half on the 4x4 array), so that overflow is reachable.
# Cluster data is compared at one free position rather than at all eight.
# The monitor clear is held low so that the counters can be followed exactly.
#
# The cover task (depth 12) reaches a lone cluster, four clusters without
# overflow, overflow in each half, the followed position in the last slot with
# an alignment error, and overflow counts over several frames in both halves.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_compact_merge.sv tct_compact.sv tct_compact_check.sv --top tct_compact_check
cover: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_compact_merge.sv tct_compact.sv tct_compact_check.sv tct_compact_cover.sv --top tct_compact_check
prep -top tct_compact_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_compact_merge.sv
../../../rtl/tct_compact.sv
tct_compact_check.sv
tct_compact_cover.sv

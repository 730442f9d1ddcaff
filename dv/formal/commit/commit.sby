# Commit proofs, unbounded by k-induction (induction depth 4 cycles)
#
# seed: the register block is driven by free legal APB transfers and a timebase model
# whose releases from frame C on may skip up to 80 frames at every other release, a
# superset of what a lowered ALIGN_DELAY does. The seed finder sees each release one
# cycle late, as the link receiver delivers it, and its energies are tied to zero.
#
# trig: the same register block and timebase model, without skips, drive the trigger
# output unit, whose sources are tied to zero. Every frame that the unit finalizes
# uses the map, the prescale factors, the latency and the prescaler restart of one
# configuration, the committed one from frame C on, and the unit has switched before
# PENDING clears. A commit that lowers ALIGN_DELAY is left out, because the unit's
# pointer then catches up over several cycles and its bound needs invariants that
# this harness does not have yet.
#
# Not covered here: the readout, singles, pair, hodoscope, multiplicity and
# calibration units and the link receiver's calibration tables. Their commit switches
# are checked in simulation only.
#
# The induction invariants are asserted in the harness, so they are proved with the
# properties.

[tasks]
seed
trig

[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
seed: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_commit_check.sv --top tct_commit_check
trig: read_slang -DTCT_BUILD_FORMAL -DTCT_COMMIT_TRIG tct_pkg.sv tct_ram_1p.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_trig_ring.sv tct_trig_out.sv tct_commit_check.sv --top tct_commit_check
prep -top tct_commit_check
trig: memory_map
trig: opt -fast
trig: opt_clean -purge

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_trig_scaler.sv
../../../rtl/tct_csr_shadow.sv
../../../rtl/tct_csr_sources.sv
../../../rtl/tct_csr.sv
../../../rtl/tct_seed_history.sv
../../../rtl/tct_seed_time.sv
../../../rtl/tct_seed_window.sv
../../../rtl/tct_seed.sv
../../../rtl/tct_trig_ring.sv
../../../rtl/tct_trig_out.sv
tct_commit_check.sv

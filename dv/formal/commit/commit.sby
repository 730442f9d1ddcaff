# Unbounded proof by k-induction (smtbmc yices, induction depth 4 cycles).
# The register block is driven by free legal APB transfers and a timebase model
# whose releases from frame C on may skip up to 80 frames at every other
# release, a superset of what a lowered ALIGN_DELAY does. The seed finder sees
# each release one cycle late, as the link receiver delivers it, and its
# energies are tied to zero. The induction invariants are asserted in the
# harness, so they are proved with the properties.

[options]
timeout 600
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_commit_check.sv --top tct_commit_check
prep -top tct_commit_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_trig_scaler.sv
../../../rtl/tct_csr_shadow.sv
../../../rtl/tct_csr_sources.sv
../../../rtl/tct_csr.sv
../../../rtl/tct_seed_history.sv
../../../rtl/tct_seed_time.sv
../../../rtl/tct_seed_window.sv
../../../rtl/tct_seed.sv
tct_commit_check.sv

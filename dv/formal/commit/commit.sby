# Commit proofs, unbounded by k-induction (induction depth 4 cycles), and a cover of the seed switch
#
# Each task proves for one unit that a commit takes effect whole in one frame: every
# frame before C uses the old configuration, every frame from C on the committed one,
# and the unit has switched before PENDING clears. The register block is driven by
# free legal APB transfers and a timebase model that releases frames in order in
# phase 0 from the sync frame on. The induction invariants are asserted in the
# harness, so they are proved with the properties.
#
# seed: releases from frame C on may skip up to 80 frames at every other release, a
# superset of what a lowered ALIGN_DELAY does. The seed finder sees each release one
# cycle late, as the link receiver delivers it, and its energies are tied to zero.
#
# trig: the trigger output unit takes the releases directly. Every frame that it
# finalizes uses the map, the prescale factors, the latency and the prescaler restart
# of one configuration. Its sources are tied to zero. Releases skip up to 80 frames
# once per commit, at the release after the release of frame C, as a lowered
# ALIGN_DELAY does. The seed form, a skip at every other release, lets the finalize
# pointer fall behind without bound, which the timebase never does.
#
# mult_calib and hodo: the releases skip as in seed. Each unit sees each release one
# cycle late and the two halves of its evaluated frame (the released frame less 4) in
# the next two cycles, in release order, a fixed-latency stand-in for the cluster
# path. Cluster contents, aux lines and tiles are tied to zero. mult_calib checks the
# calibration settings taken at each release and the multiplicity settings taken with
# each frame's clusters. hodo checks the thresholds taken at each release and the
# layer-match and cluster-X tables looked up for each frame, which the register block
# writes.
#
# single: the singles unit takes the same halves. Its cut fields and its threshold
# table share one switch, which is proved to fall on the first frame at or after C
# and on no other frame. That the table rebuilt for the commit is ready by then, and
# the values of the cut fields, are checked in simulation only (a_table_ready_at_commit
# in the unit and the top-level tests).
#
# hist: the histogram unit takes the same halves, bins every cluster under both
# settings and lets the switch pick one. The switch is proved to fall on the first
# frame at or after C and on no other frame, with the active settings following the
# model.
#
# seed_cover: the seed harness in cover mode, with the run steered by assumptions in
# tct_commit_cover.sv. The sync comes in the first phase 0 after reset with frame 0,
# every frame is released, and the bus writes free values to the seed threshold and the
# hit window and 1 to COMMIT in three back-to-back transfers and is idle after that. The
# skips after C stay free. The covers show the seed finder switching to a changed
# threshold and window, at frame C itself, and after C when a skip passes over it,
# each at step 155. The switch cannot come earlier, because C lies 72 frames past the
# write and a frame is released every other cycle, so covers are checked from step 140
# to the depth of 160 only.
#
# Not covered: the pair unit, whose window buffers hold clusters formed under both
# configurations; the readout, which stages the switch until frame C reaches its ring;
# and the link receiver's calibration tables, which switch per link at the first
# in-time record of frame C. Their switches are checked in simulation only.

[tasks]
seed
trig
mult_calib
hodo
single
hist
seed_cover

[options]
~seed_cover: mode prove
~seed_cover: depth 4
seed_cover: mode cover
seed_cover: depth 160
seed_cover: skip 140
timeout 300

[engines]
smtbmc yices

[script]
seed: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_commit_check.sv --top tct_commit_check
trig: read_slang -DTCT_BUILD_FORMAL -DTCT_COMMIT_TRIG tct_pkg.sv tct_ram_1p.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_trig_ring.sv tct_trig_out.sv tct_commit_check.sv --top tct_commit_check
mult_calib: read_slang -DTCT_BUILD_FORMAL -DTCT_COMMIT_MULT_CALIB tct_pkg.sv tct_ram_1r1w.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_mult_calib_window.sv tct_mult_calib_cosmic.sv tct_mult_calib_pulser.sv tct_mult_calib.sv tct_commit_check.sv --top tct_commit_check
hodo: read_slang -DTCT_BUILD_FORMAL -DTCT_COMMIT_HODO tct_pkg.sv tct_ram_1r1w.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_hodo.sv tct_commit_check.sv --top tct_commit_check
single: read_slang -DTCT_BUILD_FORMAL -DTCT_COMMIT_SINGLE tct_pkg.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_pde_table.sv tct_single.sv tct_commit_check.sv --top tct_commit_check
seed_cover: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_commit_check.sv tct_commit_cover.sv --top tct_commit_check
hist: read_slang -DTCT_BUILD_FORMAL -DTCT_COMMIT_HIST tct_pkg.sv tct_ram_1p.sv tct_trig_scaler.sv tct_csr_shadow.sv tct_csr_sources.sv tct_csr.sv tct_hist_bank.sv tct_hist.sv tct_commit_check.sv --top tct_commit_check
prep -top tct_commit_check
trig: memory_map
trig: opt -fast
trig: opt_clean -purge
mult_calib: memory_map
mult_calib: opt -fast
mult_calib: opt_clean -purge
hodo: memory_map
hodo: opt -fast
hodo: opt_clean -purge
single: memory_map
single: opt -fast
single: opt_clean -purge
hist: memory_map
hist: opt -fast
hist: opt_clean -purge

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_ram_1r1w.sv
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
../../../rtl/tct_mult_calib.sv
../../../rtl/tct_mult_calib_window.sv
../../../rtl/tct_mult_calib_cosmic.sv
../../../rtl/tct_mult_calib_pulser.sv
../../../rtl/tct_hodo.sv
../../../rtl/tct_pde_table.sv
../../../rtl/tct_single.sv
../../../rtl/tct_hist_bank.sv
../../../rtl/tct_hist.sv
tct_commit_check.sv
tct_commit_cover.sv

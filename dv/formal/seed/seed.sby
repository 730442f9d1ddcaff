# Bounded check, depth 16 cycles (8 frames including the reset cycle).
# Energies take four values (0, 2048, 4096 and 6144 MeV), so that ties are
# frequent and the solver is kept small. Threshold and hit window come from
# commits with free values. Two seeds clash when each lies in the 3x3 window of
# the other and their frames are no further apart than either hit window. With
# the same setup, step 17 had not finished after eight minutes.
#
# The cover task (depth 24) shows that the assumptions leave the traffic in:
# seeds alone and together, a seed one frame after the last seeds of its half
# and one inside both time windows, a seed after a hit window commit, a hit
# that leads its frame but meets a larger hit one frame later, and seeds with a
# neighbour of equal energy in the same and in the next frame.

[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 16
cover: mode cover
cover: depth 24

[engines]
bounded: abc bmc3
cover: smtbmc yices

[script]
bounded: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_seed_proof_pkg.sv tct_seed_check.sv --top tct_seed_check
cover: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_seed_proof_pkg.sv tct_seed_check.sv tct_seed_cover.sv --top tct_seed_check
prep -top tct_seed_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_seed_history.sv
../../../rtl/tct_seed_time.sv
../../../rtl/tct_seed_window.sv
../../../rtl/tct_seed.sv
tct_seed_proof_pkg.sv
tct_seed_check.sv
tct_seed_cover.sv

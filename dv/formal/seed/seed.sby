# Bounded check, depth 16 cycles (8 frames including the reset cycle).
# Energies take four values (0, 2048, 4096 and 6144 MeV), so that ties are
# frequent and the solver is kept small. Threshold and hit window come from
# commits with free values. Two seeds clash when each lies in the 3x3 window of
# the other and their frames are no further apart than either hit window. With
# the same setup, step 17 had not finished after eight minutes.

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_seed_check.sv --top tct_seed_check
prep -top tct_seed_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_seed_history.sv
../../../rtl/tct_seed_time.sv
../../../rtl/tct_seed_window.sv
../../../rtl/tct_seed.sv
tct_seed_check.sv

-F ../../../rtl/sim_models.f
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_hodo.sv
../../../rtl/tct_mult_calib.sv
../../../rtl/tct_mult_calib_cosmic.sv
../../../rtl/tct_mult_calib_pulser.sv
../../../rtl/tct_mult_calib_window.sv
tct_hodo_ref_pkg.sv
tb_tct_hodo.sv

-F ../../../rtl/sim_models.f
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_hodo.sv
../../../rtl/tct_mult_calib.sv
tct_hodo_ref_pkg.sv
tb_tct_hodo.sv

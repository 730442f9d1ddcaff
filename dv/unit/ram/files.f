-F ../../../rtl/sim_models.f
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_ram_1r1w.sv
ram_1p_checker.sv
ram_1r1w_checker.sv
tb_tct_ram.sv

../../../rtl/tct_pkg.sv
../../../rtl/tct_pde_table.sv
../../../rtl/tct_single.sv
tct_single_ref_pkg.sv
tb_tct_single.sv

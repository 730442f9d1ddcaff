../../../rtl/tct_pkg.sv
../../../rtl/tct_pair_edist.sv
tb_tct_pair_edist.sv

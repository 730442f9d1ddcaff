../../../rtl/tct_pkg.sv
../../../rtl/tct_pair_edist.sv
../../../rtl/tct_pair_judge.sv
../../../rtl/tct_pair.sv
tct_pair_ref_pkg.sv
tb_tct_pair.sv

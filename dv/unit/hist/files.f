-F ../../../rtl/sim_models.f
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_trig_scaler.sv
../../../rtl/tct_csr_shadow.sv
../../../rtl/tct_csr_sources.sv
../../../rtl/tct_csr.sv
../../../rtl/tct_hist_bank.sv
../../../rtl/tct_hist.sv
tb_tct_hist.sv

+define+TCT_BUILD_FORMAL
-F ../../../rtl/sim_models.f
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_timebase.sv
../../../rtl/tct_csr_shadow.sv
../../../rtl/tct_csr_sources.sv
../../../rtl/tct_csr.sv
../../../rtl/tct_seed_history.sv
../../../rtl/tct_seed_time.sv
../../../rtl/tct_seed_window.sv
../../../rtl/tct_seed.sv
../../../rtl/tct_trig_scaler.sv
../../../rtl/tct_trig_ring.sv
../../../rtl/tct_trig_out.sv
tb_tct_commit_drop.sv

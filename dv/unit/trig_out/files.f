-F ../../../rtl/sim_models.f
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_trig_scaler.sv
../../../rtl/tct_trig_ring.sv
../../../rtl/tct_trig_out.sv
tct_trig_ref_pkg.sv
tb_tct_trig_out.sv

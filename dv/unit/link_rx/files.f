+define+TCT_BUILD_SMALL
../../../rtl/tct_pkg.sv
-F ../../../rtl/sim_models.f
-y ../../../rtl
+libext+.sv
tct_link_model_pkg.sv
tb_tct_link_rx.sv

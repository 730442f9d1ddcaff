+define+TCT_GATE_LEVEL
../../rtl/tct_pkg.sv
../tb/tct_tb_pkg.sv
../tb/tct_tb_link_driver.sv
../tb/tct_tb_pulse_driver.sv
../tb/tct_tb_accept_driver.sv
../tb/tct_tb_apb_master.sv
../tb/tct_tb_trigger_sink.sv
../tb/tct_tb_stream_sink.sv
../tb/tb_top.sv
tct_gate_reset_check.sv

tct_tb_pkg.sv
tct_tb_link_driver.sv
tct_tb_pulse_driver.sv
tct_tb_accept_driver.sv
tct_tb_apb_master.sv
tct_tb_trigger_sink.sv
tct_tb_stream_sink.sv
tb_top.sv
-F ../formal/sva.f

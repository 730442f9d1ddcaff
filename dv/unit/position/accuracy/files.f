../../../../rtl/tct_pkg.sv
../../../../rtl/tct_position_rom_pkg.sv
../../../../rtl/tct_position_delay.sv
../../../../rtl/tct_position_recip.sv
../../../../rtl/tct_position_cordic.sv
../../../../rtl/tct_position_lane.sv
../../../../rtl/tct_position_geometry.sv
../../../../rtl/tct_position.sv
tb_tct_position_accuracy.sv

-F ../../../rtl/sim_models.f
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_fifo.sv
../../formal/fifo/tct_fifo_ideal.sv
fifo_ideal_sva.sv
fifo_checker.sv
tb_tct_fifo.sv

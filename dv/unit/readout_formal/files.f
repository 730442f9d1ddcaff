+define+TCT_BUILD_FORMAL
-F ../../../rtl/sim_models.f
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_fifo.sv
../../../rtl/tct_readout_pkg.sv
../../../rtl/tct_readout_ring.sv
../../../rtl/tct_readout_writer.sv
../../../rtl/tct_readout_queue.sv
../../../rtl/tct_readout_busy.sv
../../../rtl/tct_readout_mask.sv
../../../rtl/tct_readout_gather.sv
../../../rtl/tct_readout_reader.sv
../../../rtl/tct_readout_input.sv
../../../rtl/tct_readout_output.sv
../../../rtl/tct_readout.sv
../readout/tct_readout_ref_pkg.sv
tb_tct_readout_formal.sv

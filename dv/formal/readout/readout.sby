# Bounded check, depth 100 cycles (50 frames), stopped after 600 s.
# No commit is made, so the reset window (2 frames before, 2 after, 4095
# records) holds. Each record word is built from its frame, half and slot, so
# that every record can be told apart. The first frame reaches the record ring
# at the release of S + 30 (cycle 61), so a shorter run checks no record. Pair,
# multiplicity and calibration records are not fed.

[options]
timeout 600
mode bmc
depth 100

[engines]
abc bmc3

[script]
read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_readout_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo.sv tct_readout_gather.sv tct_readout_writer.sv tct_readout_ring.sv tct_readout_queue.sv tct_readout_busy.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout.sv tct_readout_check.sv --top tct_readout_check
prep -top tct_readout_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_readout_pkg.sv
../../../rtl/macro_models/fakeregfile_64x64.sv
../../../rtl/macro_models/fakeregfile_128x64.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_fifo.sv
../../../rtl/tct_readout_gather.sv
../../../rtl/tct_readout_writer.sv
../../../rtl/tct_readout_ring.sv
../../../rtl/tct_readout_queue.sv
../../../rtl/tct_readout_busy.sv
../../../rtl/tct_readout_mask.sv
../../../rtl/tct_readout_reader.sv
../../../rtl/tct_readout.sv
tct_readout_check.sv

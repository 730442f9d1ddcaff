tct_pkg.sv
tct_readout_pkg.sv
tct_ram_1p.sv
tct_ram_1r1w.sv
tct_fifo.sv
tct_calib.sv
tct_compact.sv
tct_compact_merge.sv
tct_csr.sv
tct_link_checker.sv
tct_link_counters.sv
tct_link_lane.sv
tct_link_reader.sv
tct_link_rx.sv
tct_pde_table.sv
tct_readout.sv
tct_readout_gather.sv
tct_readout_mask.sv
tct_readout_queue.sv
tct_readout_reader.sv
tct_readout_ring.sv
tct_readout_writer.sv
tct_seed.sv
tct_seed_history.sv
tct_seed_time.sv
tct_seed_window.sv
tct_single.sv
tct_timebase.sv
tct_trig_out.sv
tct_trig_scaler.sv
tct_top.sv

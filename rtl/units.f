tct_pkg.sv
tct_position_rom_pkg.sv
tct_readout_pkg.sv
tct_ram_1p.sv
tct_ram_1r1w.sv
tct_fifo.sv
tct_calib.sv
tct_compact.sv
tct_compact_merge.sv
tct_csr_shadow.sv
tct_csr_sources.sv
tct_csr.sv
tct_hist_bank.sv
tct_hist.sv
tct_hodo.sv
tct_link_buffer.sv
tct_link_checker.sv
tct_link_counters.sv
tct_link_lane.sv
tct_link_reader.sv
tct_link_rx.sv
tct_link_status.sv
tct_link_table.sv
tct_mult_calib.sv
tct_mult_calib_cosmic.sv
tct_mult_calib_pulser.sv
tct_mult_calib_window.sv
tct_pair.sv
tct_pair_edist.sv
tct_pair_judge.sv
tct_pde_table.sv
tct_position.sv
tct_position_cordic.sv
tct_position_delay.sv
tct_position_geometry.sv
tct_position_lane.sv
tct_position_recip.sv
tct_readout_input.sv
tct_readout_output.sv
tct_readout.sv
tct_readout_gather.sv
tct_readout_mask.sv
tct_readout_queue.sv
tct_readout_busy.sv
tct_readout_reader.sv
tct_readout_ring.sv
tct_readout_writer.sv
tct_reset_sync.sv
tct_reset_tree.sv
tct_seed.sv
tct_seed_history.sv
tct_seed_time.sv
tct_seed_window.sv
tct_single.sv
tct_timebase.sv
tct_trig_out.sv
tct_trig_ring.sv
tct_trig_scaler.sv
tct_top.sv

compact/tct_compact_sva.sv
seed/tct_seed_sva.sv
trig_out/tct_trig_out_sva.sv
readout/tct_readout_sva.sv
readout/tct_readout_gather_sva.sv
commit/tct_commit_sva.sv
commit/tct_commit_frame_sva.sv
commit/tct_commit_trig_sva.sv
commit/tct_commit_mc_sva.sv
commit/tct_commit_hodo_sva.sv
commit/tct_commit_switch_sva.sv
calib/tct_calib_round_ref.sv
calib/tct_calib_sva.sv

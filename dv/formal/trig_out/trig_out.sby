# Unbounded proof by abc pdr, stopped after 600 s.
# The configuration is committed for the sync frame S on, with LATENCY from
# LATENCY_MIN up to ALIGN_DELAY + 38, the most that the eight-frame ring serves.
# The register block would place C at least 48 frames after S, so this start
# is earlier than the block allows. Frames before C would run at the reset
# LATENCY of 256, which the formal build's ring cannot hold.

[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_ram_1r1w.sv tct_trig_scaler.sv tct_trig_out.sv tct_trig_out_check.sv --top tct_trig_out_check
prep -top tct_trig_out_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_trig_scaler.sv
../../../rtl/tct_trig_out.sv
tct_trig_out_check.sv

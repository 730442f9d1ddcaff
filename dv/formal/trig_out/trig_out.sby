# Bounded check, depth 100 cycles (49 frames after the reset cycle), stopped
# after 600 s. The configuration is committed for the sync frame S on, with
# LATENCY from LATENCY_MIN up to ALIGN_DELAY + 38, the most that the
# eight-frame ring serves. The register block would place C at least 72 frames
# after S, so this start is earlier than the block allows. Frames before C
# would run at the reset LATENCY of 256, which the formal build's ring cannot
# hold. The first word is due in cycle 80 (ALIGN_DELAY 8, sent late), so the
# depth covers only the settings whose followed word is due within it. Pair,
# multiplicity and calibration sources are not fed.

[options]
timeout 600
mode bmc
depth 100

[engines]
abc bmc3

[script]
read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_ram_1p.sv tct_trig_scaler.sv tct_trig_ring.sv tct_trig_out.sv tct_trig_out_check.sv --top tct_trig_out_check
prep -top tct_trig_out_check

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_trig_scaler.sv
../../../rtl/tct_trig_ring.sv
../../../rtl/tct_trig_out.sv
tct_trig_out_check.sv

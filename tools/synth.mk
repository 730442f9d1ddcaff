# Synthesis target

SYNTH_BUILD ?= large
SYNTH_TOP ?= tct_top
SYNTH_RESET ?= i_rst_n
SYNTH_RESET_CELLS ?= u_reset_sync* u_reset_tree*
SYNTH_SDC ?= syn/constraints.sdc
SYNTH_THREADS ?= $(shell nproc)
SYNTH_DIR = build/synth/$(SYNTH_BUILD)

# Units kept as modules, so that each gets its own figures
SYNTH_UNITS ?= tct_timebase tct_link_rx tct_seed tct_compact tct_position tct_hodo tct_single tct_pair \
  tct_mult_calib tct_trig_out tct_readout tct_csr tct_hist

.PHONY: synth

synth:
	@test -f rtl/$(SYNTH_BUILD).f || { echo "synth: rtl/$(SYNTH_BUILD).f is missing"; exit 1; }
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/summary.txt
	@echo "synth: $(SYNTH_BUILD) build, top $(SYNTH_TOP), log in $(SYNTH_DIR)/synth.log"
	status=0; \
	SYNTH_RESET_CELLS='$(SYNTH_RESET_CELLS)' gatesyn tools/synth.tcl $(SYNTH_TOP) rtl/$(SYNTH_BUILD).f $(SYNTH_SDC) $(SYNTH_DIR) \
	  $(SYNTH_RESET) $(SYNTH_THREADS) $(SYNTH_UNITS) 2>&1 | tee $(SYNTH_DIR)/synth.log || status=$$?; \
	if test -f $(SYNTH_DIR)/units.rpt; then cat $(SYNTH_DIR)/units.rpt $(SYNTH_DIR)/worst_paths.rpt; fi; \
	exit $$status

# Gate-level tests: the synthesized netlist of each build in one top-level case, started from unknown values

GATE_DIR := build/gate
GATE_THREADS ?= 4
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_BUILD_DEFINE.formal := +define+TCT_BUILD_FORMAL
GATE_BUILD_DEFINE.small := +define+TCT_BUILD_SMALL
GATE_BUILD_DEFINE.large := +define+TCT_BUILD_LARGE

gate_dir = $(GATE_DIR)/$(1)
gate_case = $(GATE_CASE.$(1))

.PHONY: gate gate-summary $(addprefix gate-,$(GATE_BUILDS)) $(addprefix gate-synth-,$(GATE_BUILDS))
.PHONY: $(addprefix gate-run-,$(GATE_BUILDS))

# Run every build to its end, in as many job slots as make is given, then fail if any of them failed
gate:
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix gate-,$(GATE_BUILDS)) || status=1; \
	$(MAKE) --no-print-directory gate-summary; \
	if test $$status -ne 0; then echo "gate: failed, see the lines above"; exit 1; fi; \
	echo "gate: passed"

gate-summary:
	@echo "gate: builds"
	@for build in $(GATE_BUILDS); do \
	  cat $(GATE_DIR)/$$build/gate.txt 2>/dev/null || echo "$$build no gate-level figures"; \
	done

# One build from synthesis to the end of its case
$(addprefix gate-,$(GATE_BUILDS)): gate-%: gate-synth-%
	@$(MAKE) --no-print-directory gate-run-$*

# Synthesize the whole build, flat, as the layout does
$(addprefix gate-synth-,$(GATE_BUILDS)): gate-synth-%:
	@test -n "$$FLOW_HOME" || { echo "gate $*: FLOW_HOME is not set"; exit 1; }
	@test -n "$(call gate_case,$*)" || { echo "gate $*: no GATE_CASE.$* is set"; exit 1; }
	@rm -rf $(call gate_dir,$*)/synth $(call gate_dir,$*)/gate.txt
	@mkdir -p $(call gate_dir,$*)/synth
	@echo "gate $*: synthesizing $(TOP) of the $* build"
	@start=$$(date +%s); \
	gatesyn tools/pnr_synth.tcl $(TOP) rtl/$*.f $(PNR_SDC) $(call gate_dir,$*)/synth i_rst_n \
	  $(GATE_THREADS) no_stages 2>&1 | tee $(call gate_dir,$*)/synth/synth.log; \
	echo $$(( $$(date +%s) - start )) > $(call gate_dir,$*)/synth/seconds.txt
	@test -f $(call gate_dir,$*)/synth/$(TOP).v || { echo "gate $*: no netlist"; exit 1; }
	@echo "gate $*: synthesized in $$(cat $(call gate_dir,$*)/synth/seconds.txt) s"

# Run the case on the netlist with the cell models, their specify blocks off, and no random start
$(addprefix gate-run-,$(GATE_BUILDS)): gate-run-%:
	@test -f $(call gate_dir,$*)/synth/$(TOP).v || { echo "gate $*: no netlist, run make gate-synth-$*"; exit 1; }
	@test -f dv/tests/cases/$(call gate_case,$*).json || { echo "gate $*: dv/tests/cases/$(call gate_case,$*).json is missing"; exit 1; }
	@rm -rf $(call gate_dir,$*)/run $(call gate_dir,$*)/gate.txt
	@mkdir -p $(call gate_dir,$*)/run
	@echo "gate $*: generating stimulus of $(call gate_case,$*)"
	$(PYTHON) dv/model/gen.py --case dv/tests/cases/$(call gate_case,$*).json --build $* --out $(call gate_dir,$*)/run
	$(PYTHON) dv/model/tct_model.py --build $* --dir $(call gate_dir,$*)/run
	@{ echo '$(GATE_BUILD_DEFINE.$*)'; \
	  echo '$(CURDIR)/$(call gate_dir,$*)/synth/$(TOP).v'; \
	  printf -- '-v %s\n' $(GATE_CELL_MODELS); \
	  echo '-F $(CURDIR)/rtl/sim_models.f'; \
	  echo '-F $(CURDIR)/dv/gate/files.f'; } > $(call gate_dir,$*)/run/sim.f
	@seed=$$(awk '$$1 == "SEED" { print $$2 }' $(call gate_dir,$*)/run/params.txt); \
	test -n "$$seed" || { echo "gate $*: params.txt gives no SEED"; exit 1; }; \
	echo "gate $*: simulating the netlist with seed $$seed"; \
	start=$$(date +%s); \
	cd $(call gate_dir,$*)/run && status=0; \
	{ poppy sim --timescale 1ns/1ps -nospecify --seed $$seed --top $(TOP_TB) -f sim.f \
	  +dir=$(CURDIR)/$(call gate_dir,$*)/run 2>&1 | tee sim.log || status=$$?; }; \
	echo "simulator exit status $$status" | tee -a sim.log; \
	echo $$(( $$(date +%s) - start )) > seconds.txt
	@grep -q '^reset check: 8 control outputs known' $(call gate_dir,$*)/run/sim.log || { echo "gate $*: no passing reset check"; exit 1; }
	@$(call judge_run,gate-$(call gate_case,$*),$(call gate_dir,$*)/run/sim.log)
	@cells=$$(awk 'NF == 3 && $$3 == "cells" { print $$1; exit }' $(call gate_dir,$*)/synth/cells.rpt 2>/dev/null); \
	echo "$* case $(call gate_case,$*) cells $${cells:-unknown}" \
	  "synth_s $$(cat $(call gate_dir,$*)/synth/seconds.txt 2>/dev/null || echo unknown)" \
	  "sim_s $$(cat $(call gate_dir,$*)/run/seconds.txt)" \
	  "$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(call gate_dir,$*)/run/sim.log | tail -1)" \
	  "$$(grep -o 'known in each of [0-9]* cycles' $(call gate_dir,$*)/run/sim.log)" \
	  | tee $(call gate_dir,$*)/gate.txt

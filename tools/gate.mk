# Gate-level test: the synthesized netlist of one build in a top-level test, started from unknown values

GATE_BUILD ?= formal
GATE_CASE ?= formal_basic
GATE_DIR := build/gate
GATE_THREADS ?= 4
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_BUILD_DEFINE.formal := +define+TCT_BUILD_FORMAL
GATE_BUILD_DEFINE.small := +define+TCT_BUILD_SMALL

.PHONY: gate gate-synth

# Synthesize the whole build, flat, as the layout does
gate-synth:
	@test -n "$$FLOW_HOME" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(GATE_DIR)/synth
	@mkdir -p $(GATE_DIR)/synth
	@echo "gate: synthesizing $(TOP) of the $(GATE_BUILD) build"
	gatesyn tools/pnr_synth.tcl $(TOP) rtl/$(GATE_BUILD).f $(PNR_SDC) $(GATE_DIR)/synth i_rst_n \
	  $(GATE_THREADS) no_stages 2>&1 | tee $(GATE_DIR)/synth/synth.log
	@test -f $(GATE_DIR)/synth/$(TOP).v || { echo "gate: no netlist"; exit 1; }

# Run the case on the netlist with the cell models, their specify blocks off, and no random start
gate: gate-synth
	@test -f dv/tests/cases/$(GATE_CASE).json || { echo "gate: dv/tests/cases/$(GATE_CASE).json is missing"; exit 1; }
	@rm -rf $(GATE_DIR)/run
	@mkdir -p $(GATE_DIR)/run
	@echo "gate: generating stimulus of $(GATE_CASE) for the $(GATE_BUILD) build"
	$(PYTHON) dv/model/gen.py --case dv/tests/cases/$(GATE_CASE).json --build $(GATE_BUILD) --out $(GATE_DIR)/run
	$(PYTHON) dv/model/tct_model.py --build $(GATE_BUILD) --dir $(GATE_DIR)/run
	@{ echo '$(GATE_BUILD_DEFINE.$(GATE_BUILD))'; \
	  echo '$(CURDIR)/$(GATE_DIR)/synth/$(TOP).v'; \
	  printf -- '-v %s\n' $(GATE_CELL_MODELS); \
	  echo '-F $(CURDIR)/rtl/sim_models.f'; \
	  echo '-F $(CURDIR)/dv/gate/files.f'; } > $(GATE_DIR)/run/sim.f
	@seed=$$(awk '$$1 == "SEED" { print $$2 }' $(GATE_DIR)/run/params.txt); \
	test -n "$$seed" || { echo "gate: params.txt gives no SEED"; exit 1; }; \
	echo "gate: simulating the netlist with seed $$seed"; \
	cd $(GATE_DIR)/run && status=0; \
	{ poppy sim --timescale 1ns/1ps -nospecify --seed $$seed --top $(TOP_TB) -f sim.f \
	  +dir=$(CURDIR)/$(GATE_DIR)/run 2>&1 | tee sim.log || status=$$?; }; \
	echo "simulator exit status $$status" | tee -a sim.log
	@grep -q '^reset check: 8 control outputs known' $(GATE_DIR)/run/sim.log || { echo "gate: no passing reset check"; exit 1; }
	@$(call judge_run,gate-$(GATE_CASE),$(GATE_DIR)/run/sim.log)

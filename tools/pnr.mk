# Layout sign-off: synthesis, place and route, report check and equivalence of each layout

PNR_DIR := build/pnr
PNR_THREADS ?= 4
PNR_CONFIG := syn/config.mk
PNR_SDC := syn/constraints.sdc
PNR_CHECK := syn/check_layout.py
PNR_EQ_BUDGET_S ?= 3600

# Cell libraries of the slow corner, as synthesis reads them
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_LIBS = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
PNR_MACRO_LIBS = $(wildcard $(PNR_LIB_DIR)/fakeram7_*.lib $(PNR_LIB_DIR)/fakeregfile_*.lib)
PNR_MACRO_PATTERN := fakeram7_[0-9]*x[0-9]*|fakeregfile_[0-9]*x[0-9]*
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_comma := ,

# Fields of a layout NAME:BUILD:TOP:RESET[:UTILIZATION] from PNR_LAYOUTS
pnr_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(PNR_LAYOUTS))))
pnr_names = $(foreach layout,$(PNR_LAYOUTS),$(word 1,$(subst :, ,$(layout))))
pnr_flow_dir = $(CURDIR)/$(PNR_DIR)/$(1)/flow
pnr_results = $(call pnr_flow_dir,$(1))/results/asap7/thame/base

.PHONY: pnr pnr-layouts pnr-eqcheck pnr-summary
.PHONY: $(addprefix pnr-,$(call pnr_names)) $(addprefix pnr-synth-,$(call pnr_names))
.PHONY: $(addprefix pnr-flow-,$(call pnr_names)) $(addprefix pnr-check-,$(call pnr_names))
.PHONY: $(addprefix pnr-eqcheck-,$(call pnr_names))

# Run every layout and the gate-level test to their ends, in as many job slots as make is given,
# and fail at the end if any step failed
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k pnr-steps || status=1; \
	$(MAKE) --no-print-directory pnr-summary; \
	if test $$status -ne 0; then echo "pnr: failed, see the lines above"; exit 1; fi; \
	echo "pnr: passed"

.PHONY: pnr-steps
pnr-steps: $(addprefix pnr-,$(call pnr_names)) gate

pnr-layouts: $(addprefix pnr-check-,$(call pnr_names))

pnr-eqcheck: $(addprefix pnr-eqcheck-,$(call pnr_names))

# One layout from synthesis to its equivalence proof
$(addprefix pnr-,$(call pnr_names)): pnr-%: pnr-check-%
	@$(MAKE) --no-print-directory pnr-eqcheck-$*

pnr-summary:
	@echo "pnr: layouts"
	@for name in $(call pnr_names); do \
	  cat $(PNR_DIR)/$$name/layout.txt 2>/dev/null || echo "$$name no layout figures"; \
	  cat $(PNR_DIR)/$$name/eqcheck.txt 2>/dev/null || echo "$$name no equivalence result"; \
	done

# Synthesize the layout top with the stages that guide the equivalence check
$(addprefix pnr-synth-,$(call pnr_names)): pnr-synth-%:
	@test -n "$$FLOW_HOME" || { echo "pnr $*: FLOW_HOME is not set"; exit 1; }
	@test -n "$(call pnr_field,$*,3)" || { echo "pnr $*: not in PNR_LAYOUTS"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/synth
	@mkdir -p $(PNR_DIR)/$*/synth
	@echo "pnr $*: synthesizing $(call pnr_field,$*,3) of the $(call pnr_field,$*,2) build"
	gatesyn tools/pnr_synth.tcl $(call pnr_field,$*,3) rtl/$(call pnr_field,$*,2).f $(PNR_SDC) \
	  $(PNR_DIR)/$*/synth $(call pnr_field,$*,4) $(PNR_THREADS) 2>&1 | tee $(PNR_DIR)/$*/synth/synth.log
	@test -f $(PNR_DIR)/$*/synth/$(call pnr_field,$*,3).v || { echo "pnr $*: no netlist"; exit 1; }

# Place and route under the stock flow, from the synthesized netlist. The flow runs its stages one
# after another, without the job slots or -k of an outer make, because its stages are not safe to
# run in parallel.
$(addprefix pnr-flow-,$(call pnr_names)): pnr-flow-%: pnr-synth-%
	@rm -rf $(PNR_DIR)/$*/flow
	@mkdir -p $(PNR_DIR)/$*/flow
	@macros="$$({ grep -Eow '$(PNR_MACRO_PATTERN)' $(PNR_DIR)/$*/synth/$(call pnr_field,$*,3).v || true; } | sort -u | tr '\n' ' ')"; \
	echo "pnr $*: laying out $(call pnr_field,$*,3), macros: $${macros:-none}"; \
	cd $(PNR_DIR)/$*/flow && \
	MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
	  WORK_HOME=$(call pnr_flow_dir,$*) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_THREADS) \
	  PNR_TOP=$(call pnr_field,$*,3) PNR_NETLIST=$(CURDIR)/$(PNR_DIR)/$*/synth/$(call pnr_field,$*,3).v \
	  PNR_MACROS="$$macros" PNR_UTILIZATION=$(call pnr_field,$*,5) > flow.log 2>&1 || { tail -40 flow.log; echo "pnr $*: the flow failed, log in $(PNR_DIR)/$*/flow/flow.log"; exit 1; }
	@echo "pnr $*: routed, log in $(PNR_DIR)/$*/flow/flow.log"

# Judge the routed layout from the flow's reports
$(addprefix pnr-check-,$(call pnr_names)): pnr-check-%: pnr-flow-%
	$(PYTHON) $(PNR_CHECK) --name $* --reports $(call pnr_flow_dir,$*)/reports/asap7/thame/base \
	  --logs $(call pnr_flow_dir,$*)/logs/asap7/thame/base --summary $(PNR_DIR)/$*/layout.txt

# Prove the routed netlist equal to the source. The checker refuses inputs in its working folder
# and paths through links, so they are copied one folder below it.
$(addprefix pnr-eqcheck-,$(call pnr_names)): pnr-eqcheck-%:
	@test -f $(call pnr_results,$*)/6_final.v || { echo "pnr $*: no routed netlist"; exit 1; }
	@test -d $(PNR_DIR)/$*/synth/stages || { echo "pnr $*: no synthesis stages"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/eq $(PNR_DIR)/$*/eqcheck.txt
	@mkdir -p $(PNR_DIR)/$*/eq/in
	@echo "pnr $*: writing the reference of $(call pnr_field,$*,3)"
	gatesyn ref --top $(call pnr_field,$*,3) $(addprefix --lib ,$(PNR_LIBS)) \
	  $(addprefix --lib ,$(PNR_MACRO_LIBS)) \
	  --findings $(PNR_DIR)/$*/eq/in/findings.txt -o $(PNR_DIR)/$*/eq/in/ref.v -F rtl/$(call pnr_field,$*,2).f \
	  > $(PNR_DIR)/$*/eq/ref.log 2>&1 || { cat $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	cp $(call pnr_results,$*)/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/stages
	@if grep -Eq '^(x|undriven|full_case|parallel_case)\b' $(PNR_DIR)/$*/eq/in/findings.txt; then \
	  grep -E '^(x|undriven|full_case|parallel_case)\b' $(PNR_DIR)/$*/eq/in/findings.txt; \
	  echo "$* eqcheck refused, the reference leaves values open" > $(PNR_DIR)/$*/eqcheck.txt; \
	  echo "pnr $*: the reference leaves values open, so no strict proof is possible"; exit 1; \
	fi
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(call pnr_field,$*,3)'"; \
	  echo "verilog_design2_top: '$(call pnr_field,$*,3)'"; \
	  echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(strip $(PNR_LIBS) $(PNR_MACRO_LIBS)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "budget_wall_s: $(PNR_EQ_BUDGET_S)"; \
	  echo "report_json: 'report.json'"; } > $(PNR_DIR)/$*/eq/job.yaml
	@echo "pnr $*: proving the routed netlist against the reference"
	@cd $(PNR_DIR)/$*/eq && status=0 && { eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$$?; } && \
	grep -h 'Verdict' eqcheck.log | sed 's/^.*\] //' ; \
	if test $$status -eq 0; then echo "$* eqcheck equivalent, golden_x free" > ../eqcheck.txt; echo "pnr $*: equivalent"; \
	else echo "$* eqcheck exit $$status" > ../eqcheck.txt; tail -20 eqcheck.log; \
	  echo "pnr $*: not proved, eqcheck exit $$status"; exit 1; fi

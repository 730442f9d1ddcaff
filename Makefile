# Thame-CTP build

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec

include tools/tools.mk
include dv/tb/top.mk
include tools/synth.mk
include dv/formal/formal.mk

TOP := tct_top
BUILDS := large small formal
BUILD_DIR := build
SEED ?= 1
PYTHON ?= python3
MODEL_TIMEOUT ?= 300

MACRO_MODELS := $(wildcard rtl/macro_models/*.sv)
LINT_WAIVERS := dv/lint/waivers.vlt
MODELS := $(wildcard dv/murphi/*.m)
SV_FILES = $(shell find rtl dv -name '*.sv' | sort)

# Tests, one folder under dv/ per line
TESTS += unit/fifo
TESTS += unit/ram
TESTS += unit/single
TESTS += unit/trig_out
TESTS += unit/readout
TESTS += unit/readout_formal
TESTS += unit/link_rx
TESTS += unit/seed
TESTS += unit/commit_drop
TESTS += unit/hist
TESTS += unit/hodo
TESTS += unit/pair
TESTS += unit/pair_edist
TESTS += unit/position

# Modules that start a test from a random state
RANDOM_START.fifo := tct_fifo
RANDOM_START.link_rx := tct_link_rx tct_timebase
RANDOM_START.seed := tct_seed tct_compact
RANDOM_START.position := tct_position tct_position_geometry
RANDOM_START.hist := tct_hist tct_hist_bank tct_csr fakeram7_256x256 fakeram7_64x256
RANDOM_START.hodo := tct_hodo tct_mult_calib tct_mult_calib_cosmic tct_mult_calib_pulser \
  tct_mult_calib_window
RANDOM_START.pair := tct_pair tct_pair_edist tct_pair_judge

TEST_NAMES := $(notdir $(TESTS))

# Layouts of make pnr, one NAME:BUILD:TOP:RESET[:UTILIZATION] a line, each unit of the formal build
# alone. A unit with many ports for its logic, or a macro taller than a square core would be, takes a
# lower utilization, so that every pin and macro finds room.
PNR_LAYOUTS += timebase:formal:tct_timebase:i_rst_n:20
PNR_LAYOUTS += link_rx:formal:tct_link_rx:i_rst_n
PNR_LAYOUTS += seed:formal:tct_seed:i_rst_n
PNR_LAYOUTS += compact:formal:tct_compact:i_rst_n
PNR_LAYOUTS += position:formal:tct_position:i_rst_n
PNR_LAYOUTS += hodo:formal:tct_hodo:i_rst_n
PNR_LAYOUTS += single:formal:tct_single:i_rst_n
PNR_LAYOUTS += pair:formal:tct_pair:i_rst_n
PNR_LAYOUTS += mult_calib:formal:tct_mult_calib:i_rst_n
PNR_LAYOUTS += trig_out:formal:tct_trig_out:i_rst_n
PNR_LAYOUTS += readout:formal:tct_readout:i_rst_n
PNR_LAYOUTS += csr:formal:tct_csr:i_rst_n
PNR_LAYOUTS += hist:formal:tct_hist:i_rst_n

# Units that hold macros at full size, from the small build, whose rings and histogram bins match the
# large build. The record ring is laid out inside the readout unit, whose registered inputs stand
# between it and the ports. Alone, every ring pin would be a port timed against a neighbour clocked
# at the root of the tree.
PNR_LAYOUTS += readout_macros:small:tct_readout:i_rst_n:70
PNR_LAYOUTS += trig_out_macros:small:tct_trig_out:i_rst_n:35
PNR_LAYOUTS += hist_macros:small:tct_hist:i_rst_n

include tools/pnr.mk

# Gate-level runs of make gate, one top-level case per build. Every word of the formal build leaves
# late, because its trigger ring is 8 frames deep, so the small build adds a short case with words on
# time.
GATE_BUILDS := formal small
GATE_CASE.formal := formal_basic
GATE_CASE.small := gate_small

include tools/gate.mk

# Tests that fail and are listed as known issues, one name and its reason a line
KNOWN_FAILURES_FILE := dv/tests/known_failures.txt
KNOWN_FAILURES := $(shell sed -e 's/\#.*//' $(KNOWN_FAILURES_FILE) 2>/dev/null | awk 'NF { print $$1 }')

# Judge a finished run from its summary line and the simulator's exit status, $(call judge_run,NAME,LOG)
judge_run = if grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(2) && grep -q '^simulator exit status 0$$' $(2); then \
    echo "test $(1): passed"; \
  elif echo " $(KNOWN_FAILURES) " | grep -q " $(1) "; then \
    echo "test $(1): failed, listed in $(KNOWN_FAILURES_FILE)"; \
  else \
    echo "test $(1): no passing summary line"; exit 1; \
  fi
test_dir = dv/$(filter %/$(1),$(TESTS))
test_top = $(basename $(notdir $(wildcard $(call test_dir,$(1))/tb_*.sv)))

# Coverage reads the test list above
include dv/coverage/coverage.mk

.PHONY: all lint lint-regs lint-tables test test-model elab model mutants format format-check check-tools clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix test-,$(TEST_NAMES))
.PHONY: $(addprefix model-,$(notdir $(basename $(MODELS))))

all: lint test elab

# Lint every build and check the register header against the specification
lint: $(addprefix lint-,$(BUILDS)) lint-regs lint-tables

# Check the generated constant tables against their generator
lint-tables:
	@echo "lint tables: position constant tables"
	$(PYTHON) rtl/tables/gen_position_tables.py --check
	@echo "lint tables: passed"

lint-regs:
	@echo "lint regs: register header and package addresses"
	$(PYTHON) sw/gen_regs.py --check

$(addprefix lint-,$(BUILDS)): lint-%:
	@test -f rtl/$*.f || { echo "lint $*: rtl/$*.f is missing"; exit 1; }
	@echo "lint $*: Verilator"
	$(call lint_verilator,$(TOP),rtl/$*.f rtl/sim_models.f,$(LINT_WAIVERS))
	@echo "lint $*: slang"
	$(call lint_slang,$(TOP),rtl/$*.f rtl/sim_models.f)
	@echo "lint $*: passed"

# Run every test in its own folder. The scenarios that simulate longest start first, so that
# none of them is left alone at the end of a parallel run.
TOP_FIRST := large_units large_basic long_run reset_edges_large position_records_large link_late_wrap \
  latency_commit_wrap link_quiet_spell
test: $(addprefix test-top-,$(filter $(TOP_TESTS),$(TOP_FIRST))) $(addprefix test-,$(TEST_NAMES)) \
  test-model test-top

# Check the reference model against independent arithmetic
test-model:
	@echo "test model: self-checks"
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/test_model.py

$(addprefix test-,$(TEST_NAMES)): test-%:
	@test -f $(call test_dir,$*)/files.f || { echo "test $*: files.f is missing"; exit 1; }
	@test -n "$(call test_top,$*)" || { echo "test $*: no tb_*.sv"; exit 1; }
	@echo "test $*: running $(call test_top,$*) with seed $(SEED)"
	@mkdir -p $(BUILD_DIR)/test/$*
	cd $(BUILD_DIR)/test/$* && status=0 && \
	  { $(call sim_run,$(call test_top,$*),$(CURDIR)/$(call test_dir,$*)/files.f,$(SEED),$(RANDOM_START.$*)) 2>&1 | tee sim.log || status=$$?; } && \
	  echo "simulator exit status $$status" | tee -a sim.log
	@$(call judge_run,$*,$(BUILD_DIR)/test/$*/sim.log)

# Synthesis reads the large build
elab:
	@test -f rtl/large.f || { echo "elab: rtl/large.f is missing"; exit 1; }
	@echo "elab: large build, top $(TOP)"
	$(call synth_lint,$(TOP),rtl/large.f,$(MACRO_MODELS))
	@echo "elab: passed"

# Murphi models, outside CI
model: $(addprefix model-,$(notdir $(basename $(MODELS))))
	@test -n "$(MODELS)" || { echo "model: no models in dv/murphi"; exit 1; }
	@echo "model: $(words $(MODELS)) passed"

$(addprefix model-,$(notdir $(basename $(MODELS)))): model-%:
	@mkdir -p $(BUILD_DIR)/model/$*
	@echo "model $*: generating the checker"
	$(call model_gen,dv/murphi/$*.m,$(BUILD_DIR)/model/$*/$*.c)
	$(call model_cc,$(BUILD_DIR)/model/$*/$*.c,$(BUILD_DIR)/model/$*/$*)
	@echo "model $*: checking, limit $(MODEL_TIMEOUT) s"
	timeout $(MODEL_TIMEOUT) $(BUILD_DIR)/model/$*/$* 2>&1 | tee $(BUILD_DIR)/model/$*/check.log
	@echo "model $*: passed"

# Position accuracy against float64 on the large and small builds
ACCURACY_BUILDS := large small
ACCURACY_DIR = $(BUILD_DIR)/accuracy/$(1)
ACCURACY_SCRIPT := dv/unit/position/accuracy/accuracy.py
ACCURACY_DEFINE.small := +define+TCT_BUILD_SMALL

.PHONY: accuracy $(addprefix accuracy-,$(ACCURACY_BUILDS))

accuracy: $(addprefix accuracy-,$(ACCURACY_BUILDS))

$(addprefix accuracy-,$(ACCURACY_BUILDS)): accuracy-%:
	@rm -rf $(call ACCURACY_DIR,$*)
	@mkdir -p $(call ACCURACY_DIR,$*)
	@echo "accuracy $*: generating cases"
	$(PYTHON) $(ACCURACY_SCRIPT) generate --build $* --out $(call ACCURACY_DIR,$*)
	@printf '%s\n' $(ACCURACY_DEFINE.$*) '-F $(CURDIR)/dv/unit/position/accuracy/files.f' \
	  > $(call ACCURACY_DIR,$*)/sim.f
	@echo "accuracy $*: simulating"
	cd $(call ACCURACY_DIR,$*) && $(call sim_run,tb_tct_position_accuracy,sim.f,$(SEED),) \
	  +dir=$(CURDIR)/$(call ACCURACY_DIR,$*) 2>&1 | tee sim.log
	@echo "accuracy $*: comparing with float64"
	$(PYTHON) $(ACCURACY_SCRIPT) check --build $* --dir $(call ACCURACY_DIR,$*)
	@echo "accuracy $*: passed"

# Mutant copies run in parallel, at most MUTANT_JOBS at once. Under make -j each row also takes a
# job slot, so the rows share the cores with the rest of the run.
MUTANT_JOBS ?= $(shell nproc)
MUTANT_TOP_TESTS := $(shell $(PYTHON) -c 'import csv, sys; \
  rows = csv.DictReader(line for line in open(sys.argv[1]) if not line.startswith(chr(35))); \
  print(" ".join(sorted({row["test"][4:] for row in rows if row["test"].startswith("top-")})))' \
  dv/mutants/mutants.csv)

# The copies take the stimulus of their top-level tests from this tree
mutants: $(foreach test,$(MUTANT_TOP_TESTS),$(call top_stimulus,$(test)))
	@test -f dv/mutants/run_mutants.py || { echo "mutants: dv/mutants/run_mutants.py is missing"; exit 1; }
	+$(PYTHON) dv/mutants/run_mutants.py --jobs $(MUTANT_JOBS)

format:
	$(call format_files,$(SV_FILES))

format-check:
	$(call format_check,$(SV_FILES))

# Open tools of coverage, the proofs and the mutant runs, beside the team tools
OPEN_TOOLS := verilator_coverage yosys yosys-abc sby eqy yices-smt2 boolector git

check-tools:
	@for tool in $(TOOL_COMMANDS) $(OPEN_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "check-tools: $$tool is not installed"; exit 1; }; \
	  echo "check-tools: found $$tool"; \
	done

clean:
	rm -rf $(BUILD_DIR)

# Line, branch and cover point coverage

ifeq ($(value test_top),)
$(error coverage.mk: include it after the test list and test_top of the Makefile)
endif

COV_DIR := $(BUILD_DIR)/coverage
COV_MIN ?= 90
COV_CXX_JOBS ?= 2
COV_RUN_TIMEOUT ?= 600
COV_REPORT := dv/coverage/report.py
COV_EXCLUSIONS := dv/coverage/exclusions
COV_BINDS := dv/coverage/tct_cover.sv

# Line and branch points come with --coverage-line, cover properties with --coverage-user.
# Lint warnings are off because make lint checks the RTL and the testbenches are not lint clean.
# The C++ is built without optimization because the generated files reach 10 MB each and take
# minutes at -Os, while an unoptimized run still ends in seconds.
COV_FLAGS := --binary --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps \
  -Wno-lint -Wno-style -j $(COV_CXX_JOBS) -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0"

# Start from a random state where the regular runs do, $(call COV_PLUSARGS,SEED,RANDOM).
# Verilator cannot limit random values to one module, and a random start elsewhere breaks unit
# testbenches that wait at time 0 for outputs of their own checkers, so other units start from 0.
COV_PLUSARGS = +verilator+seed+$(1) +verilator+rand+reset+$(if $(2),2,0)

# Scenarios of the small build
COV_TOP_TESTS := $(patsubst %:small,%,$(filter %:small,$(TOP_BUILDS)))
COV_UNITS := $(TEST_NAMES)

# Leave out long_run and link_late_wrap, whose 34,000 and 65,600 frames take longer than
# COV_RUN_TIMEOUT under the unoptimized coverage build. They exist for the 16-bit frame wrap, which
# the simulator runs in make test, and the merged data of the other runs reaches every cover point
# without them.
COV_TOP_TESTS := $(filter-out long_run link_late_wrap,$(COV_TOP_TESTS))

# Leave out the runs listed as known failures, which leave no data
COV_TOP_TESTS := $(filter-out $(patsubst top-%,%,$(filter top-%,$(KNOWN_FAILURES))),$(COV_TOP_TESTS))
COV_UNITS := $(filter-out $(KNOWN_FAILURES),$(COV_UNITS))

# Runs of make coverage. The set was chosen to reach the same cover points as every run and, within
# half a percentage point, the same line and branch coverage. make coverage-all runs every scenario
# and unit testbench and checks that this still holds. The scenarios left out run in make test.
COV_SET_TOP_TESTS := apb_errors hodo_tables late_words latency_max pair_full_load pair_latency_edge \
  readout_lower_led realign_lower reset_pulse table_read_after_write unit_registers
COV_SET_UNITS := link_rx readout

# Stop on a name that is neither a scenario nor a unit test
COV_SET_UNKNOWN := $(filter-out $(TOP_TESTS),$(COV_SET_TOP_TESTS)) \
  $(filter-out $(TEST_NAMES),$(COV_SET_UNITS))
ifneq ($(strip $(COV_SET_UNKNOWN)),)
$(error coverage.mk: unknown runs in the coverage set: $(COV_SET_UNKNOWN))
endif

COV_RTL := $(wildcard rtl/*.f rtl/*.sv rtl/macro_models/*.sv)
COV_TOP_SOURCES := $(COV_RTL) $(wildcard dv/tb/*.sv dv/tb/*.f) $(COV_BINDS)
cov_runs = $(foreach test,$(1),$(COV_DIR)/run/top-$(test)/coverage.dat) \
  $(foreach unit,$(2),$(COV_DIR)/run/unit-$(unit)/coverage.dat)
COV_RUNS := $(call cov_runs,$(filter $(COV_TOP_TESTS),$(COV_SET_TOP_TESTS)), \
  $(filter $(COV_UNITS),$(COV_SET_UNITS)))
COV_ALL_RUNS := $(call cov_runs,$(COV_TOP_TESTS),$(COV_UNITS))

.PHONY: coverage coverage-all coverage-force

coverage: $(COV_DIR)/merged.dat
	@echo "coverage: line and branch coverage of rtl/ over the coverage set, limit $(COV_MIN)%"
	$(PYTHON) $(COV_REPORT) --data $< --exclusions $(COV_EXCLUSIONS) --min $(COV_MIN) \
	  --annotate $(COV_DIR)/annotate 2>&1 | tee $(COV_DIR)/report.txt

# Run everything, report it, and check the coverage set against it
coverage-all: $(COV_DIR)/all/merged.dat
	@echo "coverage: line and branch coverage of rtl/ over every run, limit $(COV_MIN)%"
	$(PYTHON) $(COV_REPORT) --data $< --exclusions $(COV_EXCLUSIONS) --min $(COV_MIN) \
	  --annotate $(COV_DIR)/all/annotate 2>&1 | tee $(COV_DIR)/all/report.txt
	@echo "coverage: checking the coverage set against every run"
	$(PYTHON) dv/coverage/choose_runs.py --runs $(COV_DIR)/run --exclusions $(COV_EXCLUSIONS) \
	  --check $(patsubst $(COV_DIR)/run/%/coverage.dat,%,$(COV_RUNS)) \
	  2>&1 | tee $(COV_DIR)/all/check.txt

# Merge the runs, each of which left its data only when it passed
$(COV_DIR)/merged.dat: $(COV_RUNS)
	@echo "coverage: merging $(words $(COV_RUNS)) runs"
	verilator_coverage --write $@ $(COV_RUNS)

$(COV_DIR)/all/merged.dat: $(COV_ALL_RUNS)
	@echo "coverage: merging all $(words $(COV_ALL_RUNS)) runs"
	@mkdir -p $(@D)
	verilator_coverage --write $@ $(COV_ALL_RUNS)

# Compile the top-level testbench once, with the cover points bound in
$(COV_DIR)/top/sim: $(COV_TOP_SOURCES)
	@echo "coverage: compiling tb_top"
	@mkdir -p $(@D)
	verilator $(COV_FLAGS) --top-module tb_top -F rtl/small.f -F rtl/sim_models.f \
	  -F dv/tb/files.f $(COV_BINDS) --Mdir $(@D) -o sim > $(@D)/build.log 2>&1 || \
	  { grep -E '^%(Error|Warning)' $(@D)/build.log | head -20; \
	    echo "coverage: tb_top does not compile, see $(@D)/build.log"; exit 1; }
	@echo "coverage: tb_top compiled"

# Compile each unit testbench once. The cover points are bound in wherever the package is
# compiled, so that unit tests count for the units they drive.
cov_unit_binds = $(shell grep -qs 'tct_pkg\.sv' $(call test_dir,$(1))/files.f && echo $(COV_BINDS))

define COV_UNIT_RULE
$(COV_DIR)/unit/$(1)/sim: $(COV_RTL) $(wildcard $(call test_dir,$(1))/*) \
  $(call cov_unit_binds,$(1))
	@echo "coverage: compiling unit $(1)"
	@mkdir -p $$(@D)
	verilator $(COV_FLAGS) --top-module $(call test_top,$(1)) -F $(call test_dir,$(1))/files.f \
	  $(call cov_unit_binds,$(1)) --Mdir $$(@D) -o sim > $$(@D)/build.log 2>&1 || \
	  { grep -E '^%(Error|Warning)' $$(@D)/build.log | head -20; \
	    echo "coverage: unit $(1) does not compile, see $$(@D)/build.log"; exit 1; }
	@echo "coverage: unit $(1) compiled"
endef

$(foreach unit,$(COV_UNITS),$(eval $(call COV_UNIT_RULE,$(unit))))

# Run a scenario on the stimulus that the test target generated, keeping its data only when it
# passes. A run that hangs is stopped by the timeout and fails.
$(COV_DIR)/run/top-%/coverage.dat: $(COV_DIR)/top/sim $(BUILD_DIR)/test/top-%/stimulus.done coverage-force
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@seed=$$(awk '$$1 == "SEED" { print $$2 }' $(call top_dir,$*)/params.txt); \
	test -n "$$seed" || { echo "coverage top-$*: params.txt gives no SEED"; exit 1; }; \
	echo "coverage top-$*: simulating with seed $$seed"; \
	cd $(@D) && timeout $(COV_RUN_TIMEOUT) $(CURDIR)/$(COV_DIR)/top/sim \
	  +dir=$(CURDIR)/$(call top_dir,$*) $(call COV_PLUSARGS,$$seed,random) \
	  +verilator+coverage+file+run.dat > sim.log 2>&1 || \
	  { status=$$?; tail -20 sim.log; echo "coverage top-$*: exit status $$status"; exit 1; }
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(@D)/sim.log || \
	  { tail -20 $(@D)/sim.log; echo "coverage top-$*: no passing summary line"; exit 1; }
	@test -s $(@D)/run.dat || { echo "coverage top-$*: no coverage data written"; exit 1; }
	@mv $(@D)/run.dat $@
	@echo "coverage top-$*: passed, $$(grep -E '^[0-9]+ passed' $(@D)/sim.log)"

$(COV_DIR)/run/unit-%/coverage.dat: $(COV_DIR)/unit/%/sim coverage-force
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "coverage unit-$*: simulating with seed $(SEED)"
	@cd $(@D) && timeout $(COV_RUN_TIMEOUT) $(CURDIR)/$(COV_DIR)/unit/$*/sim \
	  $(call COV_PLUSARGS,$(SEED),$(RANDOM_START.$*)) +verilator+coverage+file+run.dat \
	  > sim.log 2>&1 || \
	  { status=$$?; tail -20 sim.log; echo "coverage unit-$*: exit status $$status"; exit 1; }
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(@D)/sim.log || \
	  { tail -20 $(@D)/sim.log; echo "coverage unit-$*: no passing summary line"; exit 1; }
	@test -s $(@D)/run.dat || { echo "coverage unit-$*: no coverage data written"; exit 1; }
	@mv $(@D)/run.dat $@
	@echo "coverage unit-$*: passed, $$(grep -E '^[0-9]+ passed' $(@D)/sim.log)"


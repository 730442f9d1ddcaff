# Top-level tests, one scenario file each

BUILD_DIR ?= build
PYTHON ?= python3

TOP_TESTS := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json))))
TOP_TB := tb_top
TOP_DUT := tct_top

top_dir = $(BUILD_DIR)/test/top-$(1)
# Build of each scenario, read once, as NAME:BUILD words
TOP_BUILDS := $(shell $(PYTHON) -c 'import json, os, sys; \
  print(" ".join(os.path.basename(p)[:-5] + ":" + json.load(open(p)).get("build", "small") for p in sys.argv[1:]))' \
  $(wildcard dv/tests/cases/*.json))
top_build = $(patsubst $(1):%,%,$(filter $(1):%,$(TOP_BUILDS)))

.PHONY: test-top $(addprefix test-top-,$(TOP_TESTS))

test-top: $(addprefix test-top-,$(TOP_TESTS))

TOP_MODEL := $(wildcard dv/model/*.py)
top_stimulus = $(call top_dir,$(1))/stimulus.done

# Files the testbench writes when it records the accepts, removed before each run
TOP_RECORDS := sent_l1a.txt seen_stream.txt busy_trace.txt seen_counters.txt check.log

# Judge the check that follows a run with recorded accepts, $(call judge_check,NAME,LOG)
judge_check = if grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(2) && grep -q '^check exit status 0$$' $(2); then \
    echo "test $(1): recorded accepts checked"; \
  elif echo " $(KNOWN_FAILURES) " | grep -q " $(1) "; then \
    echo "test $(1): check after the run failed, listed in $(KNOWN_FAILURES_FILE)"; \
  else \
    echo "test $(1): no passing summary line from the check after the run"; exit 1; \
  fi

# Generate the stimulus and expected files once per scenario and model version. The generator
# writes the expected files of its own model run. Coverage and the mutant copies read the same folder.
$(BUILD_DIR)/test/top-%/stimulus.done: dv/tests/cases/%.json $(TOP_MODEL)
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "test top-$*: generating stimulus and expected files for the $(call top_build,$*) build"
	$(PYTHON) dv/model/gen.py --case $< --build $(call top_build,$*) --out $(@D) > $(@D)/gen.log
	@touch $@

# Simulate from a random start state
$(addprefix test-top-,$(TOP_TESTS)): test-top-%: $(BUILD_DIR)/test/top-%/stimulus.done
	@build=$(call top_build,$*); \
	for list in rtl/$$build.f rtl/sim_models.f dv/tb/files.f; do \
	  test -f $$list || { echo "test top-$*: $$list is missing"; exit 1; }; \
	done
	@printf -- '-F $(CURDIR)/%s\n' rtl/$(call top_build,$*).f rtl/sim_models.f dv/tb/files.f > $(call top_dir,$*)/sim.f
	@seed=$$(awk '$$1 == "SEED" { print $$2 }' $(call top_dir,$*)/params.txt); \
	test -n "$$seed" || { echo "test top-$*: params.txt gives no SEED"; exit 1; }; \
	echo "test top-$*: simulating with seed $$seed"; \
	cd $(call top_dir,$*) && \
	rm -f $(TOP_RECORDS) && \
	status=0; \
	{ $(call sim_run,$(TOP_TB),sim.f,$$seed,$(TOP_DUT)) +dir=$(CURDIR)/$(call top_dir,$*) 2>&1 | tee sim.log || status=$$?; }; \
	echo "simulator exit status $$status" | tee -a sim.log
	@if grep -q '^ACCEPTS ' $(call top_dir,$*)/params.txt; then \
	  echo "test top-$*: checking the recorded accepts and stream against the model"; \
	  status=0; \
	  $(PYTHON) dv/model/check_accepts.py --build $(call top_build,$*) --dir $(call top_dir,$*) \
	    2>&1 | tee $(call top_dir,$*)/check.log || status=$$?; \
	  echo "check exit status $$status" | tee -a $(call top_dir,$*)/check.log; \
	fi
	@$(call judge_run,top-$*,$(call top_dir,$*)/sim.log)
	@if grep -q '^ACCEPTS ' $(call top_dir,$*)/params.txt; then \
	  $(call judge_check,top-$*,$(call top_dir,$*)/check.log); \
	fi

.SECONDARY: $(foreach test,$(TOP_TESTS),$(call top_stimulus,$(test)))

# Top-level tests, one scenario file each

BUILD ?= large
BUILD_DIR ?= build
PYTHON ?= python3

TOP_TESTS := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json))))
TOP_TB := tb_top
TOP_DUT := tct_top
TOP_LISTS = rtl/$(BUILD).f rtl/sim_models.f dv/tb/files.f

top_dir = $(BUILD_DIR)/test/top-$(1)

.PHONY: test-top $(addprefix test-top-,$(TOP_TESTS))

test-top: $(addprefix test-top-,$(TOP_TESTS))

# Generate the stimulus, run the model, then simulate from a random start state
$(addprefix test-top-,$(TOP_TESTS)): test-top-%:
	@for list in $(TOP_LISTS); do \
	  test -f $$list || { echo "test top-$*: $$list is missing"; exit 1; }; \
	done
	@rm -rf $(call top_dir,$*)
	@mkdir -p $(call top_dir,$*)
	@echo "test top-$*: generating stimulus for the $(BUILD) build"
	$(PYTHON) dv/model/gen.py --case dv/tests/cases/$*.json --build $(BUILD) --out $(call top_dir,$*)
	@echo "test top-$*: running the model"
	$(PYTHON) dv/model/tct_model.py --build $(BUILD) --dir $(call top_dir,$*)
	@printf -- '-F $(CURDIR)/%s\n' $(TOP_LISTS) > $(call top_dir,$*)/sim.f
	@seed=$$(awk '$$1 == "SEED" { print $$2 }' $(call top_dir,$*)/params.txt); \
	test -n "$$seed" || { echo "test top-$*: params.txt gives no SEED"; exit 1; }; \
	echo "test top-$*: simulating with seed $$seed"; \
	cd $(call top_dir,$*) && \
	$(call sim_run,$(TOP_TB),sim.f,$$seed,$(TOP_DUT)) +dir=$(CURDIR)/$(call top_dir,$*) 2>&1 | tee sim.log
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(call top_dir,$*)/sim.log || \
	  { echo "test top-$*: no passing summary line"; exit 1; }
	@echo "test top-$*: passed"

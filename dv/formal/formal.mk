# Formal proofs, one folder per property

BUILD_DIR ?= build
FORMAL_TIMEOUT ?= 900

FORMAL_JOBS := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_NAMES := $(basename $(notdir $(FORMAL_JOBS)))

formal_job = $(filter %/$(1).sby,$(FORMAL_JOBS))

.PHONY: formal $(addprefix formal-,$(FORMAL_NAMES))

formal: $(addprefix formal-,$(FORMAL_NAMES))
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no proofs in dv/formal"; exit 1; }
	@echo "formal: $(words $(FORMAL_NAMES)) passed"

# Run one proof from its own folder, which its file paths are relative to
# TMPDIR is kept short because abc can hang on a long temporary path.
$(addprefix formal-,$(FORMAL_NAMES)): formal-%:
	@command -v sby > /dev/null || { echo "formal $*: sby is not installed"; exit 1; }
	@mkdir -p $(BUILD_DIR)/formal
	@echo "formal $*: $$(head -n 1 $(call formal_job,$*) | sed 's/^# *//')"
	cd $(dir $(call formal_job,$*)) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	  sby -f -d $(CURDIR)/$(BUILD_DIR)/formal/$* $*.sby 2>&1 | tee $(CURDIR)/$(BUILD_DIR)/formal/$*.log
	@grep -q 'DONE (PASS, rc=0)' $(BUILD_DIR)/formal/$*.log || { echo "formal $*: did not pass"; exit 1; }
	@echo "formal $*: passed"

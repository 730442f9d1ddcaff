# Formal proofs, one folder per property

BUILD_DIR ?= build
FORMAL_TIMEOUT ?= 900

# Wall-clock limit of each proof in seconds, over all of its tasks
FORMAL_TIMEOUT.trig_out ?= 1500
FORMAL_TIMEOUT.commit ?= 600
FORMAL_TIMEOUT.seed ?= 660
FORMAL_TIMEOUT.readout ?= 1200

# Tasks of one proof that run side by side, where the proof gives a number
FORMAL_TASK_JOBS.readout ?= 2

# Limit and jobs of the full runs, which are left out of CI
FORMAL_FULL_TIMEOUT ?= 7200
FORMAL_FULL_JOBS ?= 4

FORMAL_JOBS := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_NAMES := $(basename $(notdir $(FORMAL_JOBS)))

formal_job = $(filter %/$(1).sby,$(FORMAL_JOBS))
formal_timeout = $(or $(FORMAL_TIMEOUT.$(1)),$(FORMAL_TIMEOUT))
# A proof's run takes its default tasks, or all of them where none is marked default. The full run
# takes the rest.
formal_tasks = $(shell sby --dumpdefaults $(call formal_job,$(1)) 2> /dev/null)
formal_full_tasks = $(filter-out $(call formal_tasks,$(1)),$(shell sby --dumptasks $(call formal_job,$(1)) 2> /dev/null))

.PHONY: formal $(addprefix formal-,$(FORMAL_NAMES))

formal: $(addprefix formal-,$(FORMAL_NAMES))
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no proofs in dv/formal"; exit 1; }
	@echo "formal: $(words $(FORMAL_NAMES)) passed"

# Run one proof from its own folder, which its file paths are relative to. A file with tasks runs
# them one after another, or that many at once where FORMAL_TASK_JOBS gives a number, each in its
# own folder. The log decides, and every task must end in PASS, so an undecided,
# failed or timed-out task fails the target, unless the proof is listed as a known failure.
# Each task folder is removed first, because a task that never starts must not leave an old log behind.
# TMPDIR is kept short because abc can hang on a long temporary path.
$(addprefix formal-,$(FORMAL_NAMES)): formal-%:
	@command -v sby > /dev/null || { echo "formal $*: sby is not installed"; exit 1; }
	@mkdir -p $(BUILD_DIR)/formal
	@echo "formal $*: $$(head -n 1 $(call formal_job,$*) | sed 's/^# *//')"
	@echo "formal $*: limit $(call formal_timeout,$*) s$(if $(call formal_tasks,$*), for tasks $(call formal_tasks,$*))"
	@rm -rf $(BUILD_DIR)/formal/$* $(foreach task,$(call formal_tasks,$*),$(BUILD_DIR)/formal/$*_$(task))
	start=$$(date +%s); \
	cd $(dir $(call formal_job,$*)) && TMPDIR=/tmp timeout $(call formal_timeout,$*) \
	  sby -f $(if $(call formal_tasks,$*),$(if $(FORMAL_TASK_JOBS.$*),-j $(FORMAL_TASK_JOBS.$*),--sequential) --prefix,-d) $(CURDIR)/$(BUILD_DIR)/formal/$* $*.sby 2>&1 \
	  | tee $(CURDIR)/$(BUILD_DIR)/formal/$*.log || true; \
	echo "formal $*: $$(( $$(date +%s) - start )) s"
	@log=$(BUILD_DIR)/formal/$*.log; \
	judge() { \
	  if echo " $(KNOWN_FAILURES) " | grep -q " formal-$* "; then \
	    echo "formal $*: $$1, listed in $(KNOWN_FAILURES_FILE)"; exit 0; \
	  fi; \
	  echo "formal $*: $$1"; exit 1; \
	}; \
	if grep 'DONE (' $$log | grep -vq 'DONE (PASS, rc=0)'; then \
	  judge "a task did not pass"; \
	fi; \
	for task in $(or $(call formal_tasks,$*),-); do \
	  if [ "$$task" = - ]; then dir=$(BUILD_DIR)/formal/$*; else dir=$(BUILD_DIR)/formal/$*_$$task; fi; \
	  test -f $$dir/logfile.txt || judge "task $$task left no log in $$dir"; \
	  tail -n 1 $$dir/logfile.txt | grep -qF 'DONE (PASS, rc=0)' || judge "task $$task did not pass"; \
	  if grep -q '^mode *cover' $$dir/config.sby; then \
	    reached=$$(grep -c 'Reached cover statement' $$dir/logfile.txt || true); \
	    ! grep -q 'unreached cover statement' $$dir/logfile.txt || judge "task $$task left a cover unreached"; \
	    [ "$$reached" -gt 0 ] || judge "task $$task reached no cover"; \
	    echo "formal $*: task $$task reached $$reached covers"; \
	  fi; \
	done; \
	echo "formal $*: passed"

# Run the tasks that a proof leaves out of its own run, such as checks of a bounded task taken
# one at a time to a depth that does not fit CI, several at once. Each must end in PASS, and
# each reports its depth and time. They run in a folder of their own, because sby keeps the
# status of every task that shares a prefix in one file, which the proof's own run removes.
.PHONY: formal-readout-full

formal-readout-full: formal-%-full:
	@command -v sby > /dev/null || { echo "formal $*-full: sby is not installed"; exit 1; }
	@test -n "$(call formal_full_tasks,$*)" || { echo "formal $*-full: no tasks beyond the default ones"; exit 1; }
	@mkdir -p $(BUILD_DIR)/formal/full
	@echo "formal $*-full: limit $(FORMAL_FULL_TIMEOUT) s for tasks $(call formal_full_tasks,$*), $(FORMAL_FULL_JOBS) at once"
	@rm -rf $(BUILD_DIR)/formal/full/$* $(foreach task,$(call formal_full_tasks,$*),$(BUILD_DIR)/formal/full/$*_$(task))
	start=$$(date +%s); \
	cd $(dir $(call formal_job,$*)) && TMPDIR=/tmp timeout $(FORMAL_FULL_TIMEOUT) \
	  sby -f -j $(FORMAL_FULL_JOBS) --prefix $(CURDIR)/$(BUILD_DIR)/formal/full/$* $*.sby \
	  $(call formal_full_tasks,$*) 2>&1 | tee $(CURDIR)/$(BUILD_DIR)/formal/full/$*.log || true; \
	echo "formal $*-full: $$(( $$(date +%s) - start )) s"
	@failed=0; \
	for task in $(call formal_full_tasks,$*); do \
	  dir=$(BUILD_DIR)/formal/full/$*_$$task; \
	  depth=$$(sed -n 's/^depth *//p' $$dir/config.sby 2> /dev/null); \
	  time=$$(sed -n 's/.*summary: Elapsed clock time .*(\([0-9]*\))$$/\1/p' $$dir/logfile.txt 2> /dev/null); \
	  if tail -n 1 $$dir/logfile.txt 2> /dev/null | grep -qF 'DONE (PASS, rc=0)'; then \
	    echo "formal $*-full: task $$task passed at depth $$depth in $$time s"; \
	  else \
	    echo "formal $*-full: task $$task did not pass"; failed=1; \
	  fi; \
	done; \
	[ $$failed = 0 ] || { echo "formal $*-full: failed"; exit 1; }; \
	echo "formal $*-full: passed"

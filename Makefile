# Aneto-OFDMRX build and test targets
BUILD ?= build
JOBS ?= 2
PYTHON ?= python3
TOP := ane_ofdmrx
RTL_F := rtl/ane_ofdmrx.f
MODELS_F := rtl/macro_models.f

.DEFAULT_GOAL := all

include tools/tools.mk

# Each simulation runs on SIM_CPUS cores of its own (dv/cpu_slot.sh), held by
# locks in CPU_LOCKS, one folder per working copy, which the planted-fault
# runs in their copies inherit
SIM_CPUS ?= 1
CPU_LOCKS ?= $(or $(TMPDIR),/tmp)/ane-cpu$(subst /,-,$(CURDIR))
export CPU_LOCKS
SIM_SLOT = dv/cpu_slot.sh $(CPU_LOCKS) $(SIM_CPUS)

# The model's linear algebra works on 4x4 matrices, where library threads
# only compete with the simulations for the cores
export OPENBLAS_NUM_THREADS := 1
export OMP_NUM_THREADS := 1

# $(call RECORD,test name,command): runs the command and records its verdict
RECORD = mkdir -p $(BUILD)/results $(BUILD)/$(1); \
	if ( $(2) ) > $(BUILD)/$(1)/log 2>&1; then \
	  echo pass > $(BUILD)/results/$(1); echo "PASS $(1)"; \
	else \
	  echo fail > $(BUILD)/results/$(1); echo "FAIL $(1) (log in $(BUILD)/$(1)/log)"; \
	  tail -n 15 $(BUILD)/$(1)/log; exit 1; \
	fi

UNIT_TESTS :=
TOP_TESTS :=
include $(sort $(wildcard dv/unit/*/test.mk))
include $(sort $(wildcard dv/top/*.mk))
include dv/mutants/mutants.mk
include $(wildcard syn/*.mk pnr/*.mk dv/formal/*.mk dv/coverage/*.mk)

# Longest tests first, so that every job stays busy to the end
LONG_TESTS := top_throughput top_track_throughput_320 top_track_benefit_320 top_mid_throughput_320 \
	top_mid_doppler_320 top_track_accuracy_320 top_track_doppler_320 top_mid_limit_fast_80 \
	top_mid_limit_slow_80 top_mid_limit_cp8_80 top_mid_limit_cp4_80 top_drift_slow_320 \
	top_drift_fast_320 top_mid_accuracy_320 top_throughput_short top_long_fast_80 \
	top_long_slow_80 top_overflow_80
ALL_TESTS := $(foreach test,$(LONG_TESTS),$(filter $(test),$(TOP_TESTS))) \
	$(filter-out $(LONG_TESTS),$(TOP_TESTS)) $(UNIT_TESTS)

# The throughput run can simulate on LONG_THREADS threads. make then runs
# JOBS - LONG_THREADS + 1 tests at a time, so no more than JOBS cores are busy.
# Two threads pay only where the throughput run is the longest path, from
# four jobs on (verification page).
LONG_THREADS ?= $(if $(filter 1 2 3,$(JOBS)),1,2)
TEST_SLOTS := $(shell echo $$(( $(JOBS) - $(LONG_THREADS) + 1 )))
ifneq ($(shell [ $(TEST_SLOTS) -ge 1 ] && echo ok),ok)
$(error LONG_THREADS must not exceed JOBS)
endif

.PHONY: all lint test elab clean $(addprefix test-,$(ALL_TESTS))

all: lint test elab

# Lint
lint:
	verilator --lint-only -Wall -f $(RTL_F) -f $(MODELS_F) --top-module $(TOP) rtl/lint/ane_waivers.vlt
	slang --top $(TOP) -f $(RTL_F) -f $(MODELS_F) --error-limit=20

# Tests: each test writes its verdict to $(BUILD)/results
test:
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results
	-@$(MAKE) -k -j$(TEST_SLOTS) --no-print-directory $(addprefix test-,$(ALL_TESTS))
	@$(PYTHON) dv/summarize.py $(BUILD)/results dv/known_issues.txt $(ALL_TESTS)

# Structural checks by the synthesis tool
elab:
	$(call ELAB_RUN,$(RTL_F),$(TOP),$(MODELS_F))

clean:
	rm -rf $(BUILD)

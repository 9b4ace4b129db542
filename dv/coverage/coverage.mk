# Line, branch and cover-bin coverage of the unit and top-level tests under Verilator
COV_DIR ?= $(BUILD)/coverage
COV_OBJ := $(COV_DIR)/obj
COV_RUN := $(COV_DIR)/run
COV_CHECK := dv/coverage/check_coverage.py

# The tests of the coverage run: the cheapest set by measured seconds that
# keeps every counted line and branch and every required cover bin of a run
# of all tests (make coverage-contribution, verification page), and the
# unit tests added since that run, which were not measured
COV_SET := top_backpressure top_bad_crc top_bank_overlap_80 top_commit top_hdr_timeout \
	top_header_streams_80 top_rpt_overflow top_spread_limit_80 top_streams_2_3_160 \
	top_streams_3_80 top_targets_4x4 top_three_ppdu top_track_streams_320 top_truncated \
	chan_update chest common_ram csr detector fine_timing framer mmse sequencer symbuf \
	sync_collide tracker \
	lane_mux lane_mux_both refresh_loop
ifneq ($(filter-out $(TOP_TESTS) $(UNIT_TESTS),$(COV_SET)),)
$(error COV_SET names tests that do not exist: $(filter-out $(TOP_TESTS) $(UNIT_TESTS),$(COV_SET)))
endif

# Tests never measured under coverage, by a reason in the verification page:
# the model's self-test runs no RTL, and the long throughput, midamble and
# channel-update tests repeat the flow of shorter tests that are measured
COV_UNMEASURED := model top_throughput \
	top_mid_throughput_320 top_mid_doppler_320 top_mid_accuracy_320 \
	top_mid_limit_fast_80 top_mid_limit_slow_80 top_mid_limit_cp8_80 top_mid_limit_cp4_80 \
	top_track_throughput_320 top_track_benefit_320 top_track_accuracy_320 top_track_doppler_320

# COV_MEASURE=1 runs every other test, for a new measurement
COV_MEASURE ?= 0
COV_ALL := $(filter-out $(COV_UNMEASURED),$(TOP_TESTS) $(UNIT_TESTS))
COV_TESTS ?= $(if $(filter 1,$(COV_MEASURE)),$(COV_ALL),$(COV_SET))

# One binary per testbench, named after its top module
COV_UNIT_DIRS := $(patsubst %/files.f,%,$(wildcard dv/unit/*/files.f))
cov_tb_of = $(basename $(notdir $(firstword $(wildcard $(1)/tb_*.sv))))
COV_TOP_BIN := $(COV_OBJ)/tb_ane_ofdmrx/Vtop
COV_UNIT_BINS := $(foreach dir,$(COV_UNIT_DIRS),$(COV_OBJ)/$(call cov_tb_of,$(dir))/Vtop)

# Unit test and testbench pairs, read from the simulator calls of each
# folder's test.mk. A unit test without a pair depends on every unit binary.
COV_UNIT_PAIRS := $(shell for mk in dv/unit/*/test.mk; do \
	tests=$$(sed -n 's/^UNIT_TESTS += //p' $$mk); \
	benches=$$(grep -o 'files\.f,tb_[A-Za-z0-9_]*' $$mk | sed 's/.*,//' | sort -u); \
	for test in $$tests; do for bench in $$benches; do echo $$test:$$bench; done; done; done)
cov_unit_bins_of = $(or $(foreach pair,$(filter $(1):%,$(COV_UNIT_PAIRS)), \
	$(COV_OBJ)/$(lastword $(subst :, ,$(pair)))/Vtop),$(COV_UNIT_BINS))
COV_BINS := $(if $(filter $(TOP_TESTS),$(COV_TESTS)),$(COV_TOP_BIN)) \
	$(sort $(foreach test,$(filter $(UNIT_TESTS),$(COV_TESTS)),$(call cov_unit_bins_of,$(test))))
COV_RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.f' -o -name '*.vlt')
COV_BUILD_DEPS := dv/coverage/ane_cov_main.cpp dv/coverage/coverage.vlt

# COV_KEEP=1 runs the binaries already built, whatever changed since
COV_KEEP ?= 0
ifeq ($(COV_KEEP),1)
COV_RTL_SOURCES :=
COV_BUILD_DEPS :=
endif

COV_FLAGS = $(VL_MODEL_FLAGS) --coverage-line --coverage-user --prefix Vtop -o Vtop \
	$(CURDIR)/dv/coverage/ane_cov_main.cpp

# Verilator's run-time objects compile to the same bytes in every coverage
# build, so they are compiled once, for an empty top, and copied into each
# build folder once its C++ is written. The copies are newer than the
# generated makefile, so make keeps them.
COV_RUNTIME := $(COV_OBJ)/runtime
COV_RUNTIME_OBJS := $(addprefix $(COV_RUNTIME)/,verilated.o verilated_cov.o \
	verilated_covergroup.o verilated_timing.o verilated_threads.o)

$(COV_RUNTIME_OBJS) &: $(COV_BUILD_DEPS) dv/coverage/ane_cov_runtime.sv
	@rm -rf $(COV_RUNTIME) && mkdir -p $(COV_RUNTIME)
	@echo "COMPILE Verilator run-time objects with coverage"
	@{ verilator $(COV_FLAGS) --top-module ane_cov_runtime --Mdir $(COV_RUNTIME) \
	  dv/coverage/ane_cov_runtime.sv && \
	  $(MAKE) -C $(COV_RUNTIME) -f Vtop.mk -j $(JOBS) $(VL_OPT) $(notdir $(COV_RUNTIME_OBJS)); \
	} > $(COV_RUNTIME)/build.log 2>&1 || { tail -n 30 $(COV_RUNTIME)/build.log; exit 1; }

# $(call COV_VERILATE,file list,top module,C++ jobs). Only the binary and its
# log are kept, because the generated C++ and its precompiled headers take
# about 200 MB a testbench and CI machines may have little disk.
COV_VERILATE = mkdir -p $(COV_OBJ)/$(2) && \
	echo "VERILATE $(2) with coverage" && \
	{ verilator $(COV_FLAGS) -j $(3) --top-module $(2) --Mdir $(COV_OBJ)/$(2) -f $(1) \
	  rtl/lint/ane_waivers.vlt dv/coverage/coverage.vlt && \
	  cp $(COV_RUNTIME_OBJS) $(COV_OBJ)/$(2)/ && \
	  $(MAKE) -C $(COV_OBJ)/$(2) -f Vtop.mk -j $(3) $(VL_OPT); \
	} > $(COV_OBJ)/$(2)/build.log 2>&1 || { tail -n 30 $(COV_OBJ)/$(2)/build.log; exit 1; }; \
	find $(COV_OBJ)/$(2) -type f ! -name Vtop ! -name build.log -delete

$(COV_TOP_BIN): $(COV_RTL_SOURCES) $(if $(COV_BUILD_DEPS),$(wildcard dv/top/*.sv dv/top/*.f)) $(COV_BUILD_DEPS) \
	| $(COV_RUNTIME_OBJS)
	@$(call COV_VERILATE,$(TOP_SIM_F),tb_ane_ofdmrx,$(JOBS))

define COV_UNIT_RULE
$(COV_OBJ)/$(2)/Vtop: $(COV_RTL_SOURCES) $(if $(COV_BUILD_DEPS),$(wildcard $(1)/*.sv $(1)/*.f)) $(COV_BUILD_DEPS) \
	| $(COV_RUNTIME_OBJS)
	@$$(call COV_VERILATE,$(1)/files.f,$(2),1)
endef
$(foreach dir,$(COV_UNIT_DIRS),$(eval $(call COV_UNIT_RULE,$(dir),$(call cov_tb_of,$(dir)))))

# Test rules call SIM_RUN with the file list, top, seed and plusargs. Every run
# writes its own data file, because some tests run the simulator more than once.
COV_SIM_RUN = $(COV_OBJ)/$(2)/Vtop +verilator+seed+$(3) +verilator+error+limit+1000 \
	+verilator+coverage+file+$$(mktemp -u $(COV_RUN)/$(COV_TEST)/coverage_XXXXXX.dat) $(4)

.PHONY: coverage coverage-build coverage-run coverage-contribution \
	$(addprefix cov-test-,$(UNIT_TESTS) $(TOP_TESTS))

coverage-build: $(COV_BINS)

# Stimulus that make test left in $(BUILD) is copied in. The generator keeps
# it only when its key still matches the model and the case.
COV_STIMULUS := samples.hex ppdu.txt report.txt llr.txt eq.txt summary.txt stimulus.key

define COV_TEST_RECIPE
@rm -rf $(COV_RUN)/$* && mkdir -p $(COV_RUN)/$*
@if [ -f $(BUILD)/$*/stimulus.key ]; then \
  for file in $(COV_STIMULUS); do \
    if [ -f $(BUILD)/$*/$$file ]; then cp $(BUILD)/$*/$$file $(COV_RUN)/$*/; fi; \
  done; \
fi
@start=$$(date +%s.%N); status=0; \
$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory test-$* BUILD=$(COV_RUN) \
  COV_DIR=$(COV_DIR) COV_TEST=$* SIM_RUN='$$(COV_SIM_RUN)' SIM_RANDOM_STATE= SIM_THREADS= || status=$$?; \
echo "$$start $$(date +%s.%N)" | awk '{ printf "%.1f\n", $$2 - $$1 }' > $(COV_RUN)/$*/seconds; \
exit $$status
@cd $(COV_RUN)/$* && rm -f $(COV_STIMULUS)
endef

$(foreach test,$(UNIT_TESTS),$(eval cov-test-$(test): $(call cov_unit_bins_of,$(test))))
$(addprefix cov-test-,$(UNIT_TESTS)): cov-test-%:
	$(COV_TEST_RECIPE)

$(addprefix cov-test-,$(TOP_TESTS)): cov-test-%: $(COV_TOP_BIN)
	$(COV_TEST_RECIPE)

# In the order of ALL_TESTS, longest first
coverage-run:
	@rm -rf $(COV_RUN) && mkdir -p $(COV_RUN)/results
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k -j$(JOBS) --no-print-directory \
	  $(addprefix cov-test-,$(filter $(COV_TESTS),$(ALL_TESTS)))

# A test that fails outside the known issues fails the target, after the
# figures. dv/coverage/known_issues.txt lists the tests that fail under
# Verilator alone.
coverage: coverage-run
	@status=0; \
	cat dv/known_issues.txt dv/coverage/known_issues.txt > $(COV_DIR)/known_issues.txt; \
	$(PYTHON) dv/summarize.py $(COV_RUN)/results $(COV_DIR)/known_issues.txt $(COV_TESTS) || status=1; \
	for test in $(COV_TESTS); do \
	  ls $(COV_RUN)/$$test/coverage_*.dat > /dev/null 2>&1 || \
	    { echo "FAIL no coverage data from $$test"; status=1; }; \
	done; \
	rm -f $(COV_DIR)/coverage.dat; \
	verilator_coverage --write $(COV_DIR)/coverage.dat $(COV_RUN)/*/coverage_*.dat || exit 1; \
	$(PYTHON) $(COV_CHECK) --data $(COV_DIR)/coverage.dat \
	  --exclusions dv/coverage/exclusions.txt --bins dv/coverage/cover_bins.txt \
	  --out $(COV_DIR) --min-line 90 --min-branch 90 || exit 1; \
	exit $$status

# After a run of every test (COV_MEASURE=1): the points each test alone hits,
# the cheapest set that keeps them, and whether COV_SET loses any. COV_TIMES
# names a file of seconds (test, seconds, verdict a line) for a run made
# elsewhere, else each test's seconds file is read.
COV_TIMES ?=
coverage-contribution:
	$(PYTHON) dv/coverage/contribution.py --run $(COV_RUN) --exclusions dv/coverage/exclusions.txt \
	  --bins dv/coverage/cover_bins.txt $(if $(COV_TIMES),--times $(COV_TIMES)) \
	  --tests $(filter-out model,$(COV_ALL)) --set $(COV_SET)

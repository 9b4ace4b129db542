# Line, branch and cover-bin coverage of the unit and top-level tests under Verilator
COV_DIR ?= $(BUILD)/coverage
COV_OBJ := $(COV_DIR)/obj
COV_RUN := $(COV_DIR)/run
COV_CHECK := dv/coverage/check_coverage.py

# Tests left out of the coverage run, with the measurement in the verification
# page. The model's self-test runs no RTL. The others hit no point that the
# remaining tests miss.
COV_SKIP_LIST := model top_throughput \
	top_accuracy_fast_320 top_accuracy_slow_320 top_bpsk_80 top_cfo_wrap top_commit_320_80 \
	top_dead_antenna_80 top_drift_fast_320 top_long_fast_80 top_long_slow_80 top_mimo_2x2 \
	top_mimo_4x4 top_overflow_80 top_ppm_fast_320 top_ppm_fast_80 top_ppm_slow_80 \
	top_rank_deficient_80 top_reset top_sidelobe_320 top_smooth_off_80 top_smooth_on_80 \
	top_snr_fast_320 top_snr_slow_320 top_stall_80 top_stall_recovery_80 top_throughput_short \
	top_two_lane_ready_320 top_two_lane_stall_10us_320 top_two_lane_stall_2us_320 \
	top_two_lane_stall_5us_320 top_two_path_320
# Long midamble and channel-update tests left out by a reason in the
# verification page, not by a measurement
COV_SKIP_REASONED := top_mid_throughput_320 top_mid_doppler_320 top_mid_accuracy_320 \
	top_mid_limit_fast_80 top_mid_limit_slow_80 top_mid_limit_cp8_80 top_mid_limit_cp4_80 \
	top_track_throughput_320 top_track_benefit_320 top_track_accuracy_320 top_track_doppler_320
COV_SKIP ?= $(COV_SKIP_LIST) $(COV_SKIP_REASONED)
COV_TESTS = $(filter-out $(COV_SKIP),$(ALL_TESTS))

# One binary per testbench, named after its top module
COV_UNIT_DIRS := $(patsubst %/files.f,%,$(wildcard dv/unit/*/files.f))
cov_tb_of = $(basename $(notdir $(firstword $(wildcard $(1)/tb_*.sv))))
COV_TOP_BIN := $(COV_OBJ)/tb_ane_ofdmrx/Vtop
COV_UNIT_BINS := $(foreach dir,$(COV_UNIT_DIRS),$(COV_OBJ)/$(call cov_tb_of,$(dir))/Vtop)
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

coverage-build: $(COV_TOP_BIN) $(COV_UNIT_BINS)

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
@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory test-$* BUILD=$(COV_RUN) \
  COV_DIR=$(COV_DIR) COV_TEST=$* SIM_RUN='$$(COV_SIM_RUN)' SIM_RANDOM_STATE= SIM_THREADS=
@cd $(COV_RUN)/$* && rm -f $(COV_STIMULUS)
endef

$(addprefix cov-test-,$(UNIT_TESTS)): cov-test-%: $(COV_UNIT_BINS)
	$(COV_TEST_RECIPE)

$(addprefix cov-test-,$(TOP_TESTS)): cov-test-%: $(COV_TOP_BIN)
	$(COV_TEST_RECIPE)

# In the order of ALL_TESTS, longest first
coverage-run:
	@rm -rf $(COV_RUN) && mkdir -p $(COV_RUN)/results
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k -j$(JOBS) --no-print-directory \
	  $(addprefix cov-test-,$(COV_TESTS))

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

# After a run of every test (COV_SKIP=model): the points each test alone hits,
# and whether COV_SKIP_LIST loses any
coverage-contribution:
	$(PYTHON) dv/coverage/contribution.py --run $(COV_RUN) --exclusions dv/coverage/exclusions.txt \
	  --skip $(filter-out model,$(COV_SKIP_LIST))

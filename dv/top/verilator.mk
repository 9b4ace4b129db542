# Top-level testbench under Verilator, with line and branch coverage on request
VL_TOP_DIR ?= $(BUILD)/verilator_top
VL_JOBS ?= $(shell nproc)
VL_COV ?= 0
VL_KIND := $(if $(filter 1,$(VL_COV)),cov,run)
VL_OBJ := $(VL_TOP_DIR)/obj_$(VL_KIND)
VL_BIN := $(VL_OBJ)/Vtb_ane_ofdmrx
VL_OUT := $(VL_TOP_DIR)/$(VL_KIND)

# The generated C++ is compiled at -O1, which builds about four times faster
# than the default -Os and runs this testbench as fast.
VL_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_MODEL_FLAGS := --cc --exe --timing --assert --x-assign fast \
	-Wno-fatal -Wno-lint -Wno-style --replication-limit 32768
VL_COMMON_FLAGS := $(VL_MODEL_FLAGS) --build -MAKEFLAGS "$(VL_OPT)"
VL_FLAGS := $(VL_COMMON_FLAGS) -j $(VL_JOBS) \
	--top-module tb_ane_ofdmrx -o Vtb_ane_ofdmrx $(CURDIR)/dv/top/ane_tb_main.cpp \
	$(if $(filter 1,$(VL_COV)),--coverage-line --coverage-user)

# Test rules call SIM_RUN with the file list, top, seed and plusargs. The
# binary already holds the first two. $(VL_TEST) comes from the sub-make.
VL_SIM_RUN = $(VL_BIN) +verilator+seed+$(3) +verilator+error+limit+1000 \
	$(if $(filter 1,$(VL_COV)),+verilator+coverage+file+$(BUILD)/$(VL_TEST)/coverage.dat) $(4)

.PHONY: verilate-top verilate-test-top verilate-coverage-top

verilate-top:
	@mkdir -p $(VL_OBJ)
	@echo "VERILATE tb_ane_ofdmrx ($(VL_KIND)), log in $(VL_TOP_DIR)/build_$(VL_KIND).log"
	@verilator $(VL_FLAGS) --Mdir $(VL_OBJ) -f $(TOP_SIM_F) rtl/lint/ane_waivers.vlt \
	  > $(VL_TOP_DIR)/build_$(VL_KIND).log 2>&1 || \
	  { tail -n 30 $(VL_TOP_DIR)/build_$(VL_KIND).log; exit 1; }
	@grep -h "Verilator: Walltime" $(VL_TOP_DIR)/build_$(VL_KIND).log || true

# One top-level test, with the same stimulus, seed and plusargs as test-<name>
verilate-test-%: verilate-top
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory test-$* \
	  BUILD=$(VL_OUT) VL_TOP_DIR=$(VL_TOP_DIR) VL_TEST=$* SIM_RUN='$$(VL_SIM_RUN)' SIM_THREADS= SIM_RANDOM_STATE=

verilate-test-top:
	@rm -rf $(VL_OUT)/results && mkdir -p $(VL_OUT)/results
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k -j$(JOBS) --no-print-directory $(addprefix verilate-test-,$(TOP_TESTS))
	@$(PYTHON) dv/summarize.py $(VL_OUT)/results dv/known_issues.txt $(TOP_TESTS)

# Coverage of every top-level test, merged, then counted over rtl/ only
verilate-coverage-top:
	@rm -f $(VL_TOP_DIR)/cov/*/coverage.dat
	-@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory verilate-test-top VL_COV=1
	@rm -f $(VL_TOP_DIR)/coverage*.dat $(VL_TOP_DIR)/coverage.info
	verilator_coverage --write $(VL_TOP_DIR)/coverage.dat \
	  --write-info $(VL_TOP_DIR)/coverage.info $(VL_TOP_DIR)/cov/top_*/coverage.dat
	@grep -a -e '^#' -e "^C '.f.rtl/" $(VL_TOP_DIR)/coverage.dat > $(VL_TOP_DIR)/coverage_rtl.dat
	@echo "rtl/ coverage of $(words $(TOP_TESTS)) top-level tests:"
	@verilator_coverage --report summary $(VL_TOP_DIR)/coverage_rtl.dat | grep -E 'line|branch'

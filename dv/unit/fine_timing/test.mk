UNIT_TESTS += fine_timing fine_timing_late

FINE_TIMING_SEEDS := 1 2 3

# The search and its confirmation on played metrics, with ane_fine_metric
# replaced by the testbench's stand-in
test-fine_timing:
	@$(call RECORD,fine_timing,for seed in $(FINE_TIMING_SEEDS); do \
	  $(PYTHON) dv/unit/fine_timing/gen.py --seed $$seed --out $(BUILD)/fine_timing/seed$$seed && \
	  $(call SIM_RUN,dv/unit/fine_timing/files.f,tb_ane_fine_timing,$$seed,+VEC_DIR=$(BUILD)/fine_timing/seed$$seed) || exit 1; \
	done)

# Second labels and energy windows inside the search window, and records after them
test-fine_timing_late:
	@$(call RECORD,fine_timing_late,$(PYTHON) dv/unit/fine_timing/gen.py --late --out $(BUILD)/fine_timing_late && \
	  $(call SIM_RUN,dv/unit/fine_timing/files.f,tb_ane_fine_timing,1,+VEC_DIR=$(BUILD)/fine_timing_late))

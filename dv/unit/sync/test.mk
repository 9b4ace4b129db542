UNIT_TESTS += sync sync_earliest sync_collide

SYNC_SEEDS := 1 2 3

# The seed 3 vectors run twice more, with each unit started from a random state
test-sync:
	@$(call RECORD,sync,for seed in $(SYNC_SEEDS); do \
	  $(PYTHON) dv/unit/sync/gen.py --seed $$seed --out $(BUILD)/sync/seed$$seed && \
	  $(call SIM_RUN,dv/unit/sync/files.f,tb_ane_sync,$$seed,+VEC_DIR=$(BUILD)/sync/seed$$seed) || exit 1; \
	done && \
	$(call SIM_RUN,dv/unit/sync/files.f,tb_ane_sync,4,+VEC_DIR=$(BUILD)/sync/seed3 \
	  $(call SIM_RANDOM_STATE,4,ane_pkt_det)) && \
	$(call SIM_RUN,dv/unit/sync/files.f,tb_ane_sync,5,+VEC_DIR=$(BUILD)/sync/seed3 \
	  $(call SIM_RANDOM_STATE,5,ane_fine_timing)))

# T0 against the earliest path on every channel, multipath included
test-sync_earliest:
	@$(call RECORD,sync_earliest,$(PYTHON) dv/unit/sync/gen.py --seed 1 --out $(BUILD)/sync_earliest && \
	  $(call SIM_RUN,dv/unit/sync/files.f,tb_ane_sync,1,+VEC_DIR=$(BUILD)/sync_earliest +T0_TRUTH))

# Seed 1 with a register-file model that returns an unknown word when a read
# meets the write of its address, so no delay line may rely on the old word
test-sync_collide:
	@$(call RECORD,sync_collide,$(PYTHON) dv/unit/sync/gen.py --seed 1 --out $(BUILD)/sync_collide && \
	  $(call SIM_RUN,dv/unit/sync/files_collide.f,tb_ane_sync,1,+VEC_DIR=$(BUILD)/sync_collide))

# T0 of the energy rule on random channels, from the golden model (a report, not a test)
.PHONY: study-sync
study-sync:
	@mkdir -p $(BUILD)/study_sync
	cd dv/unit/sync && $(PYTHON) study.py --trials 40 --seed 1 | tee $(abspath $(BUILD))/study_sync/report.txt

# Confirmation of noise, lone STFs and PPDUs at the delay-spread limit with and without the
# peak's floor test, from the golden model (a report, not a test)
.PHONY: study-sync_floor
study-sync_floor:
	@mkdir -p $(BUILD)/study_sync_floor
	$(PYTHON) dv/unit/sync/study_floor.py --seed 1 | tee $(abspath $(BUILD))/study_sync_floor/report.txt

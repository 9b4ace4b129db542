UNIT_TESTS += sync sync_earliest sync_long sync_collide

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

# T0 within N/64 of the earliest path on compact channels, multipath included
test-sync_earliest:
	@$(call RECORD,sync_earliest,$(PYTHON) dv/unit/sync/gen.py --seed 1 --cases compact --out $(BUILD)/sync_earliest && \
	  $(call SIM_RUN,dv/unit/sync/files.f,tb_ane_sync,1,+VEC_DIR=$(BUILD)/sync_earliest +T0_TRUTH))

# T0 on long channels (the three-path example and equal taps at the CP 1/8 and 1/4
# delay-spread limits, four antennas, 35 dB) within the window budget: no later than the
# first path plus N/64 less the drift, and no earlier than the last path less the limit
test-sync_long:
	@$(call RECORD,sync_long,$(PYTHON) dv/unit/sync/gen.py --seed 1 --cases long --out $(BUILD)/sync_long && \
	  $(call SIM_RUN,dv/unit/sync/files.f,tb_ane_sync,1,+VEC_DIR=$(BUILD)/sync_long +T0_TRUTH))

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

# Fine timing's confirmation under the current rule, release 1.0.3's and the ratio band alone, on
# PPDUs at the delay-spread limits, lone STFs, noise, tones and STFs followed by a random signal,
# from the golden model (a report, not a test)
.PHONY: study-sync_confirm
study-sync_confirm:
	@mkdir -p $(BUILD)/study_sync_confirm
	$(PYTHON) dv/unit/sync/study_confirm.py --seed 1 --jobs $(JOBS) > $(BUILD)/study_sync_confirm/report.txt
	@cat $(BUILD)/study_sync_confirm/report.txt

# T0 of the whole golden model against the true first path on compact, sparse and dense channels
# at every bandwidth, and the interference of its error in a data symbol (a report, not a test)
.PHONY: study-sync_t0
study-sync_t0:
	@mkdir -p $(BUILD)/study_sync_t0
	$(PYTHON) dv/unit/sync/study_t0.py --seed 1 --jobs $(JOBS) > $(BUILD)/study_sync_t0/report.txt
	@cat $(BUILD)/study_sync_t0/report.txt

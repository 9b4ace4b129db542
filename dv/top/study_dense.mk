# PPDUs through equal-power taps at the delay-spread limit of their CP, over
# every bandwidth, CP, antenna mask and four SNRs, with lone STFs ahead of some
# (a report, not a test). Each case runs as a top-level test, and a failed run
# does not stop the others. DENSE_SELECT keeps the cases whose names match a
# grep pattern, for example DENSE_SELECT=b80_cp4.
DENSE_SELECT ?= .
DENSE_SEED := 170

.PHONY: study-top_dense
study-top_dense:
	@cases=$$($(PYTHON) -m dv.model.stimulus --list | sed -n 's/^dense_sweep\.//p' \
	  | grep -e '$(DENSE_SELECT)'); \
	$(MAKE) -k -j$(JOBS) --no-print-directory $$(printf 'study-dense-%s ' $$cases); \
	$(PYTHON) -m dv.top.dense_table $(BUILD) $$cases > $(BUILD)/dense_table.txt; \
	status=$$?; cat $(BUILD)/dense_table.txt; exit $$status

study-dense-%:
	@$(call TOP_CASE,dense_$*,dense_sweep.$*,$(DENSE_SEED),+SNR_PRINTED_ONLY)

# Formal proofs (SymbiYosys). Each proof writes its verdict to
# $(BUILD)/formal/results, and `make formal` prints one line per property.
FORMAL_DIR := dv/formal
# Longest first, so that the proofs pack well on JOBS cores
FORMAL_PROOFS := sequencer_order framer_packer wstore_refresh wstore sequencer framer_output symbuf symbuf_hold
FORMAL_JOBS ?= $(JOBS)
SBY ?= sby

FORMAL_UNIT_framer := framer_packer framer_output
FORMAL_UNIT_symbuf := symbuf symbuf_hold
FORMAL_UNIT_wstore := wstore wstore_refresh
FORMAL_UNIT_sequencer := sequencer sequencer_order

.PHONY: formal formal-framer formal-symbuf formal-wstore formal-sequencer formal-report
.PHONY: $(addprefix formal-proof-,$(FORMAL_PROOFS))

# $(1): proof name. A proof passes only if sby reports PASS; a failed,
# undecided or broken run fails.
define FORMAL_PROOF_RULE
formal-proof-$(1):
	@mkdir -p $(BUILD)/formal/results
	@rm -f $(BUILD)/formal/results/$(1)
	@start=$$$$(date +%s); \
	if (cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f -d $(abspath $(BUILD))/formal/$(1) $(1).sby) \
	    > $(BUILD)/formal/$(1).log 2>&1 \
	    && grep -q '^PASS' $(BUILD)/formal/$(1)/status; then verdict=PASS; else verdict=FAIL; fi; \
	echo "$$$$verdict $$$$(( $$$$(date +%s) - start ))" > $(BUILD)/formal/results/$(1); \
	echo "$$$$verdict proof $(1) ($$$$(( $$$$(date +%s) - start )) s, log in $(BUILD)/formal/$(1).log)"; \
	test $$$$verdict = PASS
endef

$(foreach p,$(FORMAL_PROOFS),$(eval $(call FORMAL_PROOF_RULE,$(p))))

formal:
	@rm -rf $(BUILD)/formal/results
	-@$(MAKE) -k -j$(FORMAL_JOBS) --no-print-directory $(addprefix formal-proof-,$(FORMAL_PROOFS))
	@$(MAKE) --no-print-directory formal-report FORMAL_REPORT="$(FORMAL_PROOFS)"

formal-framer formal-symbuf formal-wstore formal-sequencer: formal-%:
	@rm -f $(addprefix $(BUILD)/formal/results/,$(FORMAL_UNIT_$*))
	-@$(MAKE) -k -j$(FORMAL_JOBS) --no-print-directory $(addprefix formal-proof-,$(FORMAL_UNIT_$*))
	@$(MAKE) --no-print-directory formal-report FORMAL_REPORT="$(FORMAL_UNIT_$*)"

# One line per property of the proofs asked for; a missing verdict fails
formal-report:
	@fail=0; \
	while read -r proof property; do \
	  case "$$proof" in ''|\#*) continue ;; esac; \
	  case " $(FORMAL_REPORT) " in *" $$proof "*) ;; *) continue ;; esac; \
	  result=$$(cat $(BUILD)/formal/results/$$proof 2>/dev/null); \
	  verdict=$${result%% *}; \
	  if [ "$$verdict" != PASS ]; then verdict=FAIL; fail=1; fi; \
	  echo "$$verdict $$property [$$proof]"; \
	done < $(FORMAL_DIR)/properties.txt; \
	if [ $$fail = 0 ]; then echo "formal: every proof passed"; else echo "formal: FAILED"; exit 1; fi

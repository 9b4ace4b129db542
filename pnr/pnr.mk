# Layout of the block unit by unit, each unit proved equal to its RTL after
# routing. Not part of CI.

# Largest first, so that the parallel slots end at about the same time
PNR_UNITS ?= ane_fine_timing ane_wform ane_chest ane_herm_inv ane_fft \
	ane_chan_update ane_demapper ane_gram ane_pilot_track ane_detector \
	ane_llr_framer ane_feeder ane_pkt_det ane_wform_rpt ane_hstore \
	ane_ingress ane_sequencer ane_wstore ane_refresh_loop ane_csr ane_symbuf ane_dbg_tap \
	ane_lane_mux
PNR_UNIT ?=
PNR_JOBS ?= 2
# PNR_SYNTH=0 lays out the netlist already in the unit's synthesis folder
PNR_SYNTH ?= 1

# Units whose proof against the RTL starts from a reset of two cycles. Without
# it the checker pairs none of the channel updater's registers and gives no
# answer, so that proof claims equality from reset on rather than from any
# power-up state.
EQUIV_FROM_RESET ?= ane_chan_update

PNR_SELECTED = $(if $(PNR_UNIT),$(PNR_UNIT),$(PNR_UNITS))
PNR_WORK = $(BUILD)/layout/$(1)
PNR_RESULTS = $(BUILD)/layout/$(1)/results/asap7/$(1)/base
PNR_SYN = $(BUILD)/synth/$(1)
PNR_EQUIV = $(BUILD)/layout/$(1)/equiv

.PHONY: pnr mutant-equiv $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-equiv-,$(PNR_UNITS))

# The whole list is also held against the units that the top instantiates,
# and the top must hold no logic of its own.
pnr:
	-@$(MAKE) -k -j$(PNR_JOBS) --no-print-directory $(addprefix pnr-,$(PNR_SELECTED))
	@$(PYTHON) pnr/check_layout.py --table $(addprefix $(BUILD)/layout/,$(PNR_SELECTED)); table=$$?; \
	  $(if $(PNR_UNIT),units=0,$(PYTHON) pnr/units.py --top $(TOP) --filelist $(MODELS_F) \
	  --filelist $(RTL_F) --units "$(PNR_UNITS)"; units=$$?); \
	  exit $$((table || units))

# One unit: the synthesis netlist with its stages, layout, report checks and
# the equivalence of the routed netlist to the RTL. Timing is judged after
# layout, so the netlist step of the synthesis is enough here.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: check-flow-home
	@$(PNR_CHECK_TOOLS)
ifeq ($(PNR_SYNTH),1)
	$(MAKE) --no-print-directory synth-netlist SYN_TOP=$* BUILD=$(BUILD)
endif
	rm -rf $(call PNR_WORK,$*) && mkdir -p $(call PNR_RESULTS,$*)
	cp $(call PNR_SYN,$*)/$*.v $(call PNR_RESULTS,$*)/1_2_yosys.v
	cp syn/ane_ofdmrx.sdc $(call PNR_RESULTS,$*)/1_2_yosys.sdc
	$(call PNR_FLOW,$*,$(call PNR_WORK,$*),$(call PNR_SYN,$*)/$*.v,$(call PNR_RESULTS,$*)) \
	  > $(call PNR_WORK,$*)/flow.log 2>&1 || { tail -n 30 $(call PNR_WORK,$*)/flow.log; exit 1; }
	$(MAKE) --no-print-directory pnr-equiv-$*
	$(PYTHON) pnr/check_layout.py $(call PNR_WORK,$*)

# Equivalence of a routed unit in two proofs: the RTL against the synthesis
# netlist, with the stages of that run as hints, then the synthesis netlist
# against the routed one, flop for flop. One proof from the RTL straight to
# the routed netlist ran out of time on the larger units.
$(addprefix pnr-equiv-,$(PNR_UNITS)): pnr-equiv-%:
	rm -rf $(call PNR_EQUIV,$*) && mkdir -p $(call PNR_EQUIV,$*)/rtl/in $(call PNR_EQUIV,$*)/layout/in
	cp $(call PNR_SYN,$*)/$*.v $(call PNR_EQUIV,$*)/rtl/in/synth.v
	cp -r $(call PNR_SYN,$*)/stages $(call PNR_EQUIV,$*)/rtl/in/stages
	$(call EQUIV_REF,$*,$(call PNR_EQUIV,$*)/rtl/in/reference.v,$(RTL_F),$(SYN_LIBS_SS)) \
	  > $(call PNR_EQUIV,$*)/rtl/reference.log 2>&1
	$(call EQUIV_JOB,$(call PNR_EQUIV,$*)/rtl,$*,in/reference.v,in/synth.v,in/stages,$(SYN_LIBS_SS))
	($(call EQUIV_RUN,$(call PNR_EQUIV,$*)/rtl)); echo $$? > $(call PNR_EQUIV,$*)/rtl/exit_code
	cp $(call PNR_SYN,$*)/$*.v $(call PNR_EQUIV,$*)/layout/in/synth.v
	cp $(call PNR_RESULTS,$*)/6_final.v $(call PNR_EQUIV,$*)/layout/in/routed.v
	$(call EQUIV_PAIRED_JOB,$(call PNR_EQUIV,$*)/layout,$*,in/synth.v,in/routed.v,$(SYN_LIBS_SS))
	($(call EQUIV_RUN,$(call PNR_EQUIV,$*)/layout)); echo $$? > $(call PNR_EQUIV,$*)/layout/exit_code

# Mutant 27, applied to a copy, synthesized and proved against the RTL as it is
MUTANT_EQUIV_ID ?= 27
MUTANT_EQUIV_TOP ?= ane_fft
MUTANT_EQUIV = $(BUILD)/mutant_equiv

mutant-equiv:
	@$(PNR_CHECK_TOOLS)
	rm -rf $(MUTANT_EQUIV) && mkdir -p $(MUTANT_EQUIV)/in
	$(PYTHON) pnr/mutant_copy.py --id $(MUTANT_EQUIV_ID) --copy $(MUTANT_EQUIV)/copy
	cd $(MUTANT_EQUIV)/copy && $(call EQUIV_SYNTH,$(MUTANT_EQUIV_TOP),$(abspath $(MUTANT_EQUIV))/in/mutant.v,$(abspath $(MUTANT_EQUIV))/in/stages,$(abspath syn/ane_ofdmrx.sdc),$(RTL_F),$(SYN_LIBS_SS)) \
	  > $(abspath $(MUTANT_EQUIV))/synth.log 2>&1
	$(call EQUIV_REF,$(MUTANT_EQUIV_TOP),$(MUTANT_EQUIV)/in/reference.v,$(RTL_F),$(SYN_LIBS_SS)) \
	  > $(MUTANT_EQUIV)/reference.log 2>&1
	$(call EQUIV_JOB,$(MUTANT_EQUIV),$(MUTANT_EQUIV_TOP),in/reference.v,in/mutant.v,in/stages,$(SYN_LIBS_SS))
	($(call EQUIV_RUN,$(MUTANT_EQUIV))) || { tail -n 5 $(MUTANT_EQUIV)/equiv.log; exit 1; }
	@tail -n 1 $(MUTANT_EQUIV)/equiv.log

# Equivalence proofs by Yosys, outside CI. The former single fine-timing module
# and the split are taken from git.
FT_FORMER := 88b0ec2^
FT_SPLIT := 88b0ec2
FT_EQUIV_DIR := $(BUILD)/equiv/fine_timing
FT_SPLIT_FILES := ane_fine_metric ane_fine_energy ane_fine_cfo ane_fine_timing

.PHONY: equiv-fine-timing equiv-fine-timing-split

equiv-fine-timing: equiv-fine-timing-split

# The split as committed against the module it replaced
equiv-fine-timing-split:
	@rm -rf $(FT_EQUIV_DIR)/split
	@mkdir -p $(FT_EQUIV_DIR)/split/former $(FT_EQUIV_DIR)/split/rtl
	@git show $(FT_FORMER):rtl/sync/ane_fine_timing.sv > $(FT_EQUIV_DIR)/split/former/ane_fine_timing.sv
	@for module in $(FT_SPLIT_FILES); do \
	  git show $(FT_SPLIT):rtl/sync/$$module.sv > $(FT_EQUIV_DIR)/split/rtl/$$module.sv || exit 1; \
	done
	@echo "fine timing: split of $(FT_SPLIT) against the single module of $(FT_FORMER)"
	@dv/formal/equiv_fine_timing.sh $(FT_EQUIV_DIR)/split/work \
	  $(FT_EQUIV_DIR)/split/former $(FT_EQUIV_DIR)/split/rtl

# The channel updater's RTL against its synthesis netlist, outside CI. The
# netlist is the one that make pnr or make synth-netlist SYN_TOP=ane_chan_update
# left in the synthesis folder.
CU_EQUIV_DIR := $(BUILD)/equiv/chan_update
CU_NETLIST := $(BUILD)/synth/ane_chan_update/ane_chan_update.v

.PHONY: equiv-chan-update

equiv-chan-update:
	@test -f $(CU_NETLIST) || { echo "missing $(CU_NETLIST): run make synth-netlist SYN_TOP=ane_chan_update"; exit 1; }
	@rm -rf $(CU_EQUIV_DIR) && mkdir -p $(CU_EQUIV_DIR)
	@echo "channel updater: RTL against $(CU_NETLIST)"
	@dv/formal/equiv_chan_update.sh $(CU_EQUIV_DIR) $(CU_NETLIST) $(SYN_LIBS_SS)

# Synthesis of the block or of one unit, static timing at two corners, and
# the gate-level runs of the block's netlist

SYN_TOP ?= $(TOP)
SYN_SDC ?= syn/ane_ofdmrx.sdc
SYN_THREADS ?= 4
SYN_DIR = $(BUILD)/synth/$(SYN_TOP)
SYN_NETLIST = $(SYN_DIR)/$(SYN_TOP).v

# ASAP7 libraries: RVT cells at the slow (SS) and fast (FF) corners, then
# the fakeram macros, which have one set of tables
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
SYN_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_$(1)_nldm_211120.lib.gz INVBUF_RVT_$(1)_nldm_220122.lib.gz \
	OA_RVT_$(1)_nldm_211120.lib.gz SIMPLE_RVT_$(1)_nldm_211120.lib.gz \
	SEQ_RVT_$(1)_nldm_220123.lib)
SYN_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
	fakeram7_2048x39.lib fakeram7_256x32.lib fakeram7_256x256.lib fakeregfile_128x64.lib)
SYN_LIBS_SS = $(call SYN_CELL_LIBS,SS) $(SYN_MACRO_LIBS)
SYN_LIBS_FF = $(call SYN_CELL_LIBS,FF) $(SYN_MACRO_LIBS)

STA ?= sta
# $(call STA_CORNER,corner,libraries)
STA_CORNER = STA_CORNER=$(1) STA_TOP=$(SYN_TOP) STA_NETLIST=$(SYN_NETLIST) \
	STA_SDC=$(SYN_SDC) STA_LIBS="$(2)" STA_REPORTS=$(SYN_DIR)/reports \
	$(STA) -no_init -no_splash -exit syn/sta_corners.tcl > $(SYN_DIR)/sta_$(1).log 2>&1

.PHONY: synth synth-netlist synth-timing synth-check gatesim check-flow-home

check-flow-home:
	@test -n "$(FLOW_HOME)" && test -d $(ASAP7_LIB_DIR) || \
	  { echo "FLOW_HOME must name the flow folder that holds platforms/asap7"; exit 1; }

# The netlist, then both corners, then the figures; synth-timing and
# synth-check redo the later steps on the netlist that is there
synth:
	@$(MAKE) --no-print-directory synth-netlist
	@$(MAKE) --no-print-directory synth-timing

synth-timing: check-flow-home
	$(call STA_CORNER,ss,$(SYN_LIBS_SS)) || { tail -n 20 $(SYN_DIR)/sta_ss.log; exit 1; }
	$(call STA_CORNER,ff,$(SYN_LIBS_FF)) || { tail -n 20 $(SYN_DIR)/sta_ff.log; exit 1; }
	@$(MAKE) --no-print-directory synth-check

synth-check:
	@$(PYTHON) tools/check_reports.py $(SYN_DIR) > $(SYN_DIR)/figures.txt; status=$$?; \
	  cat $(SYN_DIR)/figures.txt; exit $$status

synth-netlist: check-flow-home
	@rm -rf $(SYN_DIR) && mkdir -p $(SYN_DIR)
	$(call SYNTH_RUN,$(SYN_TOP),$(SYN_DIR),$(SYN_SDC),$(RTL_F),$(SYN_THREADS),$(SYN_LIBS_SS)) \
	  > $(SYN_DIR)/synth.log 2>&1 || { tail -n 20 $(SYN_DIR)/synth.log; exit 1; }

# Gate-level runs of the block's netlist (outside CI): the reset check from
# x, then two short PPDUs through the top-level testbench, the second with
# the decision-directed update on. The tap dump of the update case is
# compared with the model with the update on and off.
GATE_DIR = $(BUILD)/gatesim
GATE_NETLIST = $(BUILD)/synth/$(TOP)/$(TOP).v
GATE_CASE ?= gate.bpsk_1sym_80
GATE_TRACK_CASE ?= gate.track_80
GATE_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) \
	$(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_SOURCES = $(GATE_MODELS) $(GATE_DIR)/$(TOP)_gates.v --timescale 1ns/1ps

# $(call GATE_TRACK_CHECK,folder): the update's effect on the tap
GATE_TRACK_CHECK = $(PYTHON) -m dv.gate.track_effect $(1) $(1)/tap.txt --case $(GATE_TRACK_CASE)

gatesim: check-flow-home
	@test -f $(GATE_NETLIST) || { echo "no netlist at $(GATE_NETLIST): run make synth first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	sed 's/^module $(TOP)(/module $(TOP)_gates(/' $(GATE_NETLIST) > $(GATE_DIR)/$(TOP)_gates.v
	@$(call RECORD,gate_reset,$(call GATESIM_RUN,dv/gate/gate_reset.f,tb_ane_gate_reset,1,$(GATE_SOURCES)))
	@$(call RECORD,gate_top,$(PYTHON) -m dv.model.stimulus --case $(GATE_CASE) --out $(BUILD)/gate_top && \
	  $(call GATESIM_RUN,dv/gate/gate_top.f,tb_ane_ofdmrx,1,$(GATE_SOURCES) \
	  +CASE_DIR=$(BUILD)/gate_top +RUN_DIR=$(BUILD)/gate_top))
	@$(call RECORD,gate_track,$(PYTHON) -m dv.model.stimulus --case $(GATE_TRACK_CASE) \
	  --out $(BUILD)/gate_track && \
	  $(call GATESIM_RUN,dv/gate/gate_top.f,tb_ane_ofdmrx,1,$(GATE_SOURCES) \
	  +CASE_DIR=$(BUILD)/gate_track +RUN_DIR=$(BUILD)/gate_track \
	  +TAP_DUMP=$(BUILD)/gate_track/tap.txt) && \
	  $(call GATE_TRACK_CHECK,$(BUILD)/gate_track))

# The update case on the RTL, from x as on the netlist. Not in make test.
.PHONY: test-gate_track
test-gate_track:
	@$(call RECORD,gate_track_rtl,$(PYTHON) -m dv.model.stimulus --case $(GATE_TRACK_CASE) \
	  --out $(BUILD)/gate_track_rtl --cache && \
	  $(call SIM_RUN,$(TOP_SIM_F),tb_ane_ofdmrx,1,+CASE_DIR=$(BUILD)/gate_track_rtl \
	  +RUN_DIR=$(BUILD)/gate_track_rtl +TAP_DUMP=$(BUILD)/gate_track_rtl/tap.txt) && \
	  $(call GATE_TRACK_CHECK,$(BUILD)/gate_track_rtl))

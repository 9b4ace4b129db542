# Layout and equivalence commands

ROUTER ?= laypnr
EQCHECK ?= eqcheck
PNR_CORES ?= 4

# Without the router the flow would fall back to another binary
PNR_CHECK_TOOLS = for tool in $(ROUTER) $(EQCHECK) $(SYNTH); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# $(call PNR_FLOW,unit,work folder,netlist,results folder): the stock flow on
# the router, from the netlist already copied into the results folder. The -o
# options keep the flow from synthesizing the netlist again. The flow runs
# serially with none of our make flags, because its steps leave files that
# no rule names, which a parallel or -k make trips over.
PNR_FLOW = MAKEFLAGS= $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(abspath $(2)) \
	DESIGN_NAME=$(1) PNR_UNIT=$(1) PNR_NETLIST=$(abspath $(3)) \
	OPENROAD_EXE=$(shell command -v $(ROUTER)) NUM_CORES=$(PNR_CORES) \
	-o $(abspath $(4))/1_2_yosys.v -o $(abspath $(4))/1_2_yosys.sdc

# $(call EQUIV_REF,top,reference file,file list,libraries): the RTL as the
# word-level reference of the equivalence check, macros as boxes
EQUIV_REF = $(SYNTH) ref --top $(1) $(addprefix --lib ,$(4)) \
	--findings $(2).findings -o $(2) -f $(3)

# $(call EQUIV_SYNTH,top,netlist,stages folder,sdc,file list,libraries):
# synthesis of a copy of the RTL, with the register and reset settings of
# synth.tcl and the inner stages that the checker takes as hints
EQUIV_SYNTH = $(SYNTH) --top $(1) $(addprefix --lib ,$(6)) --threads $(PNR_CORES) \
	--sdc $(4) --same-polarity --reset-gates --gates-where-needed --mem-max-bits 4096 \
	--stages $(3) -o $(2) -f $(5)

# $(call EQUIV_JOB,folder,top,reference,netlist,hints,libraries): the job
# file; reference, netlist and hints lie in a folder below the job's
EQUIV_JOB = $(PYTHON) tools/equiv_job.py --folder $(1) --top $(2) \
	--reference $(3) --netlist $(4) --hints $(5) --clock i_clk \
	--budget $(EQUIV_BUDGET) $(addprefix --lib ,$(6)) \
	$(if $(filter $(2),$(EQUIV_FROM_RESET)),--reset i_rst_n=0 --reset-cycles 2)
EQUIV_BUDGET ?= 1800

# $(call EQUIV_PAIRED_JOB,folder,top,reference netlist,netlist,libraries):
# two gate netlists, register by register
EQUIV_PAIRED_JOB = $(PYTHON) tools/equiv_job.py --folder $(1) --top $(2) \
	--reference $(3) --netlist $(4) --paired --clock i_clk \
	--budget $(EQUIV_BUDGET) $(addprefix --lib ,$(5))

# $(call EQUIV_RUN,folder): only exit 0 is a proof; 2 is no answer
EQUIV_RUN = cd $(1) && $(EQCHECK) --config job.yaml > equiv.log 2>&1

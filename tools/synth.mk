# Synthesis and gate-level simulation commands

SYNTH_SCRIPT := tools/synth.tcl

# $(call SYNTH_RUN,top,output folder,sdc,file list,threads,libraries): the
# netlist goes to <output folder>/<top>.v and the reports to <output folder>/reports
SYNTH_RUN = $(SYNTH) $(SYNTH_SCRIPT) $(1) $(2) $(3) $(4) $(5) $(6)

# $(call GATESIM_RUN,file list,top,seed,extra options): the netlist with the
# cell models, zero-delay (specify blocks off), from x
GATESIM_RUN = $(SIM) sim -nospecify -f $(1) --top $(2) --seed $(3) $(4)

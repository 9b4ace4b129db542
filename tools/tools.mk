# Tool commands for the make targets. Only this folder names the tools.

include $(filter-out tools/tools.mk,$(sort $(wildcard tools/*.mk)))

SIM ?= poppy
SYNTH ?= gatesyn

# Threads for the build and output of one run. More only add CPU time, since
# make already runs a test per core.
SIM_BUILD_THREADS ?= 1

# Compiled designs of four-state runs, shared by the runs of one build.
# poppy keys each entry by the design and its options, and writes it under a
# temporary name before linking it in, so parallel runs may share the folder.
# A random start state is part of the key, so two-state runs, one seed each,
# would never share an entry and stay out.
SIM_CACHE ?= $(BUILD)/sim-cache

# STOP_AT_FIRST_ERROR=1 ends a run at its first error (the planted-fault runs)
SIM_STOP = $(if $(filter 1,$(STOP_AT_FIRST_ERROR)),--stop-after-errors 1)

# $(call SIM_RUN,filelist,top,seed,extra options). SIM_SLOT, set by the
# Makefile, may name a command that runs the simulator on CPUs of its own.
SIM_RUN = $(SIM_SLOT) $(SIM) sim -f $(1) --top $(2) --seed $(3) --build-threads $(SIM_BUILD_THREADS) \
	$(SIM_STOP) $(if $(findstring --two-state,$(4)),,--cache $(SIM_CACHE)) $(4)

# Simulation threads of one run: $(call SIM_THREADS,count)
SIM_THREADS = --threads $(1)

# Random start state for the device under test
# $(call SIM_RANDOM_STATE,seed,module)
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# $(call ELAB_RUN,filelist,top,macro model filelist): macro models are trusted, not judged
ELAB_RUN = $(SYNTH) lint --top $(2) --rules chip --no-latches $(addprefix --ours ,$(shell cat $(3))) -f $(1)

# Every tool the CI targets call must be on PATH: the team's simulator and
# synthesis, then the open tools for lint, coverage and proofs
CI_TOOLS := $(SIM) $(SYNTH) verilator verilator_coverage slang sby yosys yosys-smtbmc \
	yices-smt2 bitwuzla

.PHONY: check-tools
check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Team tool commands
#
# The Makefile includes this file. Every command line that names the
# simulator, the synthesis tool, the router or the equivalence checker is
# written here, so the rest of the project speaks only of the step.

SIMULATOR ?= poppy
SYNTHESIS ?= gatesyn

# Simulation of a SystemVerilog testbench, with the state of MODULE random at
# the start: $(call SIM_RUN,FILELIST,TOP,SEED,MODULE)
SIM_RUN = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) \
  $(if $(4),--two-state=random:$(3) --two-state-module $(4))

# Verilator-compatible front end for the C++ harness
SIM_VERILATE = $(SIMULATOR) verilate

# Elaboration check of one build: no latch, loop, undriven or multiply driven net.
# The RAM macro models are trusted and not judged.
ELAB_MACROS = $(foreach model,$(wildcard rtl/models/*.sv),--ours $(model))
ELAB_CHECK = $(SYNTHESIS) lint --top $(TOP) --rules chip --no-latches --check-all $(ELAB_MACROS)

# Commands that must be on the path
TEAM_TOOLS = $(SIMULATOR) $(SYNTHESIS)

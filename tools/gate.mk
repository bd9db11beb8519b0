# Gate-level simulation commands

SIMULATOR ?= poppy

# Four-state run of a SystemVerilog testbench from X, with the specify blocks
# of the cell models off: $(call GATE_SIM_RUN,FILELIST,TOP,SEED,PARAMETERS)
GATE_SIM_RUN = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) -nospecify $(addprefix -G,$(4))

# Verilator-compatible front end for the C++ harness around a netlist. It
# refuses -nospecify and, like Verilator, drops specify blocks and delays.
GATE_VERILATE = $(SIMULATOR) verilate

# Commands that the gate-level runs need on the path
GATE_TOOLS = $(SIMULATOR)

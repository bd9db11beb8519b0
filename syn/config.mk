# Layout of one block on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Netlist and constraints from synthesis
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# RAM macros
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Build at the slow corner and sign off at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The reorder buffer alone gets a larger core, because its 16 RAM
# macros left the logic beside them too little room to route at 45%.
export CORE_UTILIZATION = $(if $(filter qz_rob,$(PNR_UNIT)),35,45)
export PLACE_DENSITY = 0.60

# Small units have more ports than the edge of their core holds at every
# second track, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold repair past the flow's buffer cap
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr_hold.tcl

# Repair hold to 10 ps above zero, not to zero. The parasitics of the
# detailed route took up to 5 ps from hold paths that the estimate after
# global route had left just clear, on the macro address pins of the write
# queue. The checks themselves stay at zero.
export HOLD_SLACK_MARGIN = 10

export NUM_CORES = 2

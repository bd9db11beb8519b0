# Synthesis and layout commands
#
# syn/syn.mk includes this file and speaks only of the variables below.

SYNTHESIS ?= gatesyn
ROUTER ?= laypnr
SYN_SCRIPT := tools/synth.tcl

# Synthesis of one top: $(call SYN_RUN,TOP,SOURCES,PARAMETERS,OUTPUT_DIR)
SYN_RUN = SYN_TOP='$(1)' SYN_SOURCES='$(2)' SYN_PARAMS='$(3)' SYN_OUT='$(4)' \
  SYN_LIBS='$(SYN_LIBS)' SYN_LEFS='$(SYN_LEFS)' SYN_DONT_USE='$(SYN_DONT_USE)' \
  SYN_TIE_HIGH='$(SYN_TIE_HIGH)' SYN_TIE_LOW='$(SYN_TIE_LOW)' SYN_RESET='$(SYN_RESET)' \
  SYN_SDC='$(SYN_SDC)' SYN_THREADS='$(SYN_THREADS)' SYN_PATHS='$(SYN_PATHS)' \
  $(SYNTHESIS) $(SYN_SCRIPT)

# Failing paths of a synthesis log, one line for each group of bits, worst first:
# $(call SYN_PATH_TABLE,LOG)
SYN_PATH_TABLE = awk ' \
  function group(name) { sub(/\$$.*$$/, "", name); sub(/\/(CLK|D)$$/, "", name); gsub(/\[[0-9]+\]/, "[*]", name); return name }; \
  function flush() { \
    if (end == "") return; \
    key = group(start) " " group(end); \
    if (!(key in count)) { order[++groups] = key; first[key] = sprintf("%9s %5d", slack, depth) }; \
    count[key]++; end = "" }; \
  /^== failing paths/ { on = 1; next }; \
  /^== end of failing paths/ { flush(); on = 0 }; \
  !on { next }; \
  /^Endpoint / { flush(); end = $$2; sub(/,$$/, "", end); slack = $$4; depth = 0 }; \
  /^Startpoint / { start = $$2; sub(/,$$/, "", start) }; \
  / -> .*\(.*\)/ && !/\/CLK -> / { depth++ }; \
  END { \
    printf "%9s %5s %5s  %s\n", "slack", "depth", "ends", "start and end"; \
    for (i = 1; i <= groups; i++) printf "%s %5d  %s\n", first[order[i]], count[order[i]], order[i] } \
  ' $(1)

# Slack by the estimate of the layout that synthesis built for: $(call SYN_ESTIMATE,LOG)
SYN_ESTIMATE = sed -n 's/^Note: \[FLOW-040\] /synth: layout estimate: /p' $(1)

# Stock layout flow on the router: $(call PNR_RUN,CONFIG,WORK_DIR,TARGET)
PNR_RUN = $(MAKE) -C $(2) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  OPENROAD_EXE=$$(command -v $(ROUTER)) $(3)

# Commands that synthesis and layout need on the path
SYN_TOOLS = $(SYNTHESIS) $(ROUTER)

# Equivalence of a routed netlist against its RTL, from the reference and
# stages of its synthesis: $(call EQUIV_RUN,TOP,SYNTH_DIR,NETLIST,WORK_DIR)
EQUIV ?= eqcheck
EQUIV_SCRIPT := tools/equiv.sh
EQUIV_BUDGET ?= 1800
EQUIV_RUN = EQUIV='$(EQUIV)' sh $(EQUIV_SCRIPT) $(1) $(SYN_CLOCK) $(2) $(3) $(4) $(EQUIV_BUDGET) $(SYN_LIBS)
SYN_TOOLS += $(EQUIV)

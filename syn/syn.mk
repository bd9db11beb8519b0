# Synthesis and layout rules

include tools/synth.mk

SYN_DIR ?= $(BUILD)/syn
SYN_THREADS ?= 2
SYN_PATHS ?= 200
SYN_SDC := syn/qz_dmc.sdc
SYN_RESET := i_rst_n
SYN_CLOCK := i_clk

# ASAP7 cells at the slow corner, as the stock flow names them
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
ASAP7_LEF_DIR := $(PLATFORM_DIR)/lef
SYN_CELL_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_TIE_HIGH := TIEHIx1_ASAP7_75t_R H
SYN_TIE_LOW := TIELOx1_ASAP7_75t_R L
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM macros of the wrappers
RAM_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
  fakeram7_2048x39 fakeregfile_64x64
RAM_LIBS := $(foreach macro,$(RAM_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
RAM_LEFS := $(foreach macro,$(RAM_MACROS),$(ASAP7_LEF_DIR)/$(macro).lef)

# The macros' Liberty files are in nanoseconds, so they are read after the cells
SYN_LIBS = $(SYN_CELL_LIBS) $(RAM_LIBS)
SYN_LEFS = $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef \
  $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef $(RAM_LEFS)

# Units that are synthesized alone
SYN_UNITS := qz_wq qz_sched qz_rob qz_axi_wr qz_axi_rd qz_fe qz_ecc_dec qz_ecc_enc \
  qz_regs qz_rq qz_phy_if qz_recovery qz_rh qz_scrub qz_power qz_log_merge qz_adr qz_subch
SYN_PACKAGES := rtl/qz_pkg.sv rtl/qz_ecc_pkg.sv
SYN_BUILDS := large small

.PHONY: synth synth-check synth-unit synth-units $(addprefix synth-,$(SYN_BUILDS)) \
        pnr pnr-check pnr-synth pnr-flow pnr-report pnr-signoff pnr-figures-check pnr-equiv \
        pnr-equiv-selftest pnr-unit

synth-check:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYN_LIBS) $(SYN_LEFS); do \
	  test -f $$lib || { echo "synth: missing $$lib"; exit 1; }; \
	done
	@for tool in $(SYN_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "synth: $$tool is not on the path"; exit 1; }; \
	done

# Run one synthesis into $(4), print its figures and failing paths
define syn_one
	@echo "synth: $(1) $(3)"
	@mkdir -p $(4)
	@( $(call SYN_RUN,$(1),$(2),$(3),$(abspath $(4))) 2>&1; echo $$? > $(4)/status ) \
	  | tee $(4)/synth.log | grep --line-buffered '^synth:'
	@test "$$(cat $(4)/status)" = 0 || { tail -20 $(4)/synth.log; echo "synth: $(1) failed"; exit 1; }
	@$(call SYN_ESTIMATE,$(4)/synth.log)
	@$(call SYN_PATH_TABLE,$(4)/synth.log) > $(4)/paths.txt
	@echo "synth: worst paths of $(1) in $(4)/paths.txt"; head -11 $(4)/paths.txt
endef

# Fail on a worst setup slack with ideal clocks that is negative, or that
# the log does not give: $(call syn_slack_check,LOG,NAME)
syn_slack_check = awk -v name='$(2)' ' \
  /^synth: .* worst setup slack / { slack = $$(NF - 1); found++ }; \
  END { \
    if (found != 1 || slack !~ /^-?[0-9]+(\.[0-9]+)?$$/) { print "synth: " name ": no worst slack in the log"; exit 1 }; \
    if (slack ~ /^-/) { print "synth: " name ": worst setup slack " slack " ps, the clock is missed"; exit 1 }; \
    print "synth: " name ": worst setup slack " slack " ps, the clock is met" }' $(1)

# Whole design, both builds, each timed at the clock of the SDC
synth: $(addprefix synth-,$(SYN_BUILDS))

$(addprefix synth-,$(SYN_BUILDS)): synth-%: synth-check
	$(call syn_one,$(TOP),-f $(RTL_F),$(patsubst -G%,%,$(PARAMS_$*)),$(SYN_DIR)/$(TOP)_$*)
	@$(call syn_slack_check,$(SYN_DIR)/$(TOP)_$*/synth.log,$(TOP) $* build)

# One unit, with its package and the modules that it instantiates
synth-unit: synth-check
	@test -n "$(UNIT)" || { echo "synth: give UNIT=name"; exit 1; }
	@test -f rtl/$(UNIT).sv || { echo "synth: no rtl/$(UNIT).sv"; exit 1; }
	$(call syn_one,$(UNIT),$(SYN_PACKAGES) rtl/$(UNIT).sv -y rtl,,$(SYN_DIR)/$(UNIT))

# Every unit in the list; one that is missing or fails is reported and counts as a failure
synth-units:
	@failed=""; for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "synth: not synthesized:$$failed"; exit 1; }

# Layouts of make pnr. The large build is far past 40,000 cells, so every
# unit is laid out alone at its full size (qz_rob at its default META_W, not
# the front end's), the subchannel alone with the large build's two ranks, and
# the whole design at the small build's size, which times the paths between
# the units. The largest go first.
PNR_UNITS := qz_wq qz_rq qz_fe qz_sched qz_phy_if qz_rob qz_rh qz_recovery qz_regs \
  qz_axi_wr qz_ecc_dec qz_scrub qz_axi_rd qz_ecc_enc qz_log_merge qz_power qz_adr
PNR_LAYOUTS := $(TOP)_small qz_subch $(PNR_UNITS)

# Top, sources and parameters of a layout that is not a unit at its defaults.
# The small build's layout synthesizes into the folder of make synth-small.
PNR_TOP_$(TOP)_small := $(TOP)
PNR_SOURCES_$(TOP)_small := -f $(RTL_F)
PNR_PARAMS_$(TOP)_small := $(patsubst -G%,%,$(PARAMS_small))

# Layout of one of them, by name
PNR_UNIT ?= qz_wq
PNR_TARGET ?= grt
PNR_TOP = $(or $(PNR_TOP_$(PNR_UNIT)),$(PNR_UNIT))
PNR_SOURCES = $(or $(PNR_SOURCES_$(PNR_UNIT)),$(SYN_PACKAGES) rtl/$(PNR_UNIT).sv -y rtl)
PNR_PARAMS ?= $(PNR_PARAMS_$(PNR_UNIT))
PNR_SYN = $(SYN_DIR)/$(PNR_UNIT)
PNR_DIR = $(call pnr_dir,$(PNR_UNIT))
PNR_RESULTS = $(call pnr_results,$(PNR_UNIT))

# Folder of a layout, and its results folder inside it: $(call pnr_dir,NAME)
pnr_dir = $(SYN_DIR)/pnr_$(1)
pnr_results = results/asap7/$(1)/base

# Give PNR_REUSE=1 to go on from the last finished stage with the netlist already copied
PNR_KEEP = $(if $(PNR_REUSE),-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc)

pnr-check: synth-check
	@test -f $(PNR_SYN)/$(PNR_TOP).v || \
	  { echo "pnr: no netlist of $(PNR_UNIT), run make pnr-synth UNIT=$(PNR_UNIT) first"; exit 1; }

PNR_VARS = PNR_UNIT=$(PNR_UNIT) PNR_TOP=$(PNR_TOP) PNR_NETLIST=$(abspath $(PNR_SYN)/$(PNR_TOP).v) \
  PNR_SDC=$(abspath $(SYN_SDC)) RAM_MACROS="$(RAM_MACROS)"

# Synthesize a layout's top. PNR_PARAMS gives a unit other parameter values
# (such as NUM_RANKS=1) for a layout at a reduced size, and should come with
# another SYN_DIR, so the full-size results stay.
pnr-synth: synth-check
	@test -n "$(UNIT)" || { echo "pnr: give UNIT=name"; exit 1; }
	@test -n "$(PNR_SOURCES_$(UNIT))" || test -f rtl/$(UNIT).sv || { echo "pnr: no rtl/$(UNIT).sv"; exit 1; }
	$(call syn_one,$(PNR_TOP),$(PNR_SOURCES),$(PNR_PARAMS),$(PNR_SYN))

pnr-synth pnr-unit: PNR_UNIT = $(UNIT)

# Stock layout flow on the synthesized netlist, up to PNR_TARGET
pnr-flow: pnr-check
	@mkdir -p $(PNR_DIR)
	@echo "pnr: $(PNR_UNIT) to $(PNR_TARGET) in $(PNR_DIR)"
	+$(call PNR_RUN,syn/config.mk,$(PNR_DIR),$(PNR_TARGET)) $(PNR_KEEP) $(PNR_VARS)

# Figures of a routed layout, measured again from its final database
PNR_FIGURES = $(PNR_DIR)/figures.log

pnr-report: pnr-check
	@test -f $(PNR_DIR)/$(PNR_RESULTS)/6_final.odb || \
	  { echo "pnr: $(PNR_UNIT) is not routed, run make pnr-flow PNR_UNIT=$(PNR_UNIT) PNR_TARGET=finish"; exit 1; }
	@rm -f $(PNR_FIGURES)
	+@$(call PNR_RUN,syn/config.mk,$(PNR_DIR),run) RUN_SCRIPT=$(abspath syn/pnr_report.tcl) \
	  RUN_LOG_NAME_STEM=7_figures $(PNR_VARS) > $(PNR_FIGURES) 2>&1 || \
	  { tail -20 $(PNR_FIGURES); echo "pnr: figures of $(PNR_UNIT) failed"; exit 1; }
	@grep '^pnr: figure ' $(PNR_FIGURES) || { echo "pnr: no figures in $(PNR_FIGURES)"; exit 1; }

# Check the figures of a routed layout: timed at the clock of the SDC, every
# net routed, no router violation, no negative setup or hold slack at either corner
PNR_FIGURE_NAMES := cells area utilization nets unrouted_nets wire_length drc antenna clock_period \
  setup_WC hold_WC setup_BC hold_BC
PNR_CLOCK_PERIOD := $(shell awk '$$1 == "set" && $$2 == "clock_period" { print $$3 }' $(SYN_SDC))

pnr-signoff: pnr-report
	@$(MAKE) --no-print-directory pnr-figures-check PNR_UNIT=$(PNR_UNIT)

# Check the figures already measured, in PNR_FIGURES
pnr-figures-check:
	@test -f $(PNR_FIGURES) || { echo "pnr: no figures in $(PNR_FIGURES)"; exit 1; }
	@awk -v unit=$(PNR_UNIT) -v names="$(PNR_FIGURE_NAMES)" -v period="$(PNR_CLOCK_PERIOD)" ' \
	  /^pnr: figure / { count[$$3]++; value[$$3] = $$4 }; \
	  END { \
	    n = split(names, list, " "); bad = 0; \
	    for (i = 1; i <= n; i++) { \
	      name = list[i]; \
	      if (count[name] != 1 || value[name] !~ /^-?[0-9]+(\.[0-9]+)?$$/) { \
	        print "pnr: " unit ": figure " name " is missing or cannot be read"; bad = 1; continue }; \
	      printf "pnr: %s: %s %s\n", unit, name, value[name] }; \
	    if (period !~ /^[0-9]+(\.[0-9]+)?$$/) { print "pnr: no clock period in the SDC"; bad = 1 }; \
	    if (!bad) { \
	      if (value["clock_period"] != period) { print "pnr: " unit ": timed at " value["clock_period"] " ps, not " period; bad = 1 }; \
	      if (value["unrouted_nets"] != 0) { print "pnr: " unit ": " value["unrouted_nets"] " nets are not routed"; bad = 1 }; \
	      if (value["drc"] != 0) { print "pnr: " unit ": " value["drc"] " router violations"; bad = 1 }; \
	      if (value["antenna"] != 0) { print "pnr: " unit ": " value["antenna"] " nets break an antenna rule"; bad = 1 }; \
	      for (i = 1; i <= n; i++) \
	        if (list[i] ~ /^(setup|hold)_/ && value[list[i]] < 0) { \
	          print "pnr: " unit ": negative " list[i] " slack"; bad = 1 } }; \
	    print "pnr: " unit ": sign-off " (bad ? "failed" : "passed"); \
	    exit bad }' $(PNR_FIGURES) | tee $(PNR_SIGNOFF); \
	  exit $${PIPESTATUS[0]}

PNR_SIGNOFF = $(PNR_DIR)/signoff.txt

# Prove the routed netlist of a layout equal to its RTL. Proofs take turns
# on one lock, because the proof of a whole subchannel takes about 12 GB and
# two of them at once would not fit a 24 GB machine.
PNR_EQUIV_DIR = $(SYN_DIR)/equiv_$(PNR_UNIT)
PNR_EQUIV_LOCK = $(SYN_DIR)/equiv.lock

pnr-equiv: pnr-check
	@test -f $(PNR_DIR)/$(PNR_RESULTS)/6_final.v || \
	  { echo "pnr: $(PNR_UNIT) is not routed, run make pnr-flow PNR_UNIT=$(PNR_UNIT) PNR_TARGET=finish"; exit 1; }
	@command -v flock > /dev/null || { echo "pnr: flock is not on the path"; exit 1; }
	@flock $(PNR_EQUIV_LOCK) env \
	  $(call EQUIV_RUN,$(PNR_TOP),$(PNR_SYN),$(PNR_DIR)/$(PNR_RESULTS)/6_final.v,$(PNR_EQUIV_DIR)) \
	  | tee $(PNR_DIR)/equiv.txt; exit $${PIPESTATUS[0]}

# One layout from RTL to a checked layout and equivalence proof
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr: give UNIT=name"; exit 1; }
	@rm -f $(PNR_SIGNOFF) $(PNR_DIR)/equiv.txt
	$(MAKE) --no-print-directory pnr-synth UNIT=$(UNIT)
	$(MAKE) --no-print-directory pnr-flow PNR_UNIT=$(UNIT) PNR_TARGET=finish
	@status=0; \
	  $(MAKE) --no-print-directory pnr-signoff PNR_UNIT=$(UNIT) || status=1; \
	  $(MAKE) --no-print-directory pnr-equiv PNR_UNIT=$(UNIT) || status=1; \
	  exit $$status

# Every layout of PNR_LAYOUTS, PNR_JOBS at a time, then the gate-level runs
# of the small build's netlist. Each layout's output goes to its own log, and
# a layout that fails or leaves no status counts as a failure. A layout runs
# as a serial make without keep-going, because the stock flow makes some of
# its files as side effects of other steps, and with its own parameters from
# its first stage, whatever the environment holds.
PNR_JOBS ?= 3
PNR_LOGS = $(SYN_DIR)/pnr_logs

pnr: synth-check
	@rm -rf $(PNR_LOGS)
	@mkdir -p $(PNR_LOGS)
	@echo "pnr: $(words $(PNR_LAYOUTS)) layouts, $(PNR_JOBS) at a time, logs in $(PNR_LOGS)"
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-layout-,$(PNR_LAYOUTS)) || true
	@for run in gate-test gate-reset; do \
	  echo "pnr: $$run on the small build's netlist"; \
	  $(MAKE) --no-print-directory $$run > $(PNR_LOGS)/$$run.log 2>&1; \
	  echo $$? > $(PNR_LOGS)/$$run.status; \
	  grep -E "^$$run: .*(passed|failed)" $(PNR_LOGS)/$$run.log; \
	done
	@failed=""; \
	for layout in $(PNR_LAYOUTS); do \
	  dir=$(call pnr_dir,$$layout); \
	  tail -n 1 $$dir/signoff.txt 2>/dev/null || echo "pnr: $$layout: no sign-off"; \
	  tail -n 1 $$dir/equiv.txt 2>/dev/null || echo "equiv: $$layout: no proof"; \
	  test "$$(cat $(PNR_LOGS)/$$layout.status 2>/dev/null)" = 0 || failed="$$failed $$layout"; \
	done; \
	for run in gate-test gate-reset; do \
	  test "$$(cat $(PNR_LOGS)/$$run.status 2>/dev/null)" = 0 || failed="$$failed $$run"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: $(words $(PNR_LAYOUTS)) layouts and both gate-level runs passed"

$(addprefix pnr-layout-,$(PNR_LAYOUTS)): pnr-layout-%:
	@echo "pnr: $* started"
	@start=$$(date +%s); status=0; \
	  $(MAKE) --no-print-directory -j1 -S pnr-unit UNIT=$* PNR_PARAMS='$(PNR_PARAMS_$*)' PNR_REUSE= \
	    > $(PNR_LOGS)/$*.log 2>&1 || status=$$?; \
	  echo $$status > $(PNR_LOGS)/$*.status; \
	  echo "pnr: $* $$([ $$status = 0 ] && echo passed || echo failed) after $$(( $$(date +%s) - start )) s"; \
	  if [ $$status = 0 ]; then rm -f $(call pnr_stage_files,$*); fi; \
	  exit $$status

# Databases of the inner stages of a layout. A layout that passes in make pnr
# keeps only its final results, because the stages of the two largest take
# about 10 GB each: $(call pnr_stage_files,NAME)
pnr_stage_files = $(addprefix $(call pnr_dir,$(1))/$(call pnr_results,$(1))/, \
  [1-5]_*.odb 6_1_*.odb 6_1_merged.gds route.guide)

# Show that the equivalence check can fail: turn the first AND2 cell of the
# routed netlist into an OR2 and expect a difference, not a pass or no answer
PNR_MUTANT_DIR = $(SYN_DIR)/equiv_mutant_$(PNR_UNIT)

pnr-equiv-selftest: pnr-check
	@test -f $(PNR_DIR)/$(PNR_RESULTS)/6_final.v || \
	  { echo "pnr: $(PNR_UNIT) is not routed, run make pnr-flow PNR_UNIT=$(PNR_UNIT) PNR_TARGET=finish"; exit 1; }
	@mkdir -p $(PNR_MUTANT_DIR)
	@line=$$(grep -n -m1 '^ *AND2x[0-9]*_ASAP7_75t_R ' $(PNR_DIR)/$(PNR_RESULTS)/6_final.v | cut -d: -f1); \
	  test -n "$$line" || { echo "pnr: no AND2 cell in the netlist of $(PNR_UNIT)"; exit 1; }; \
	  sed "$${line}s/AND2x\([0-9]*\)_ASAP7_75t_R/OR2x\1_ASAP7_75t_R/" $(PNR_DIR)/$(PNR_RESULTS)/6_final.v \
	    > $(PNR_MUTANT_DIR)/net.v; \
	  echo "pnr: $(PNR_UNIT): line $$line of the routed netlist made an OR2"; \
	  status=0; \
	  $(call EQUIV_RUN,$(PNR_TOP),$(PNR_SYN),$(PNR_MUTANT_DIR)/net.v,$(PNR_MUTANT_DIR)/work) \
	    > $(PNR_MUTANT_DIR)/equiv.txt 2>&1 || status=$$?; \
	  tail -n 1 $(PNR_MUTANT_DIR)/equiv.txt; \
	  test $$status = 1 || { echo "pnr: $(PNR_UNIT): the changed netlist gave exit $$status, not a difference"; exit 1; }; \
	  echo "pnr: $(PNR_UNIT): the changed netlist was found different"

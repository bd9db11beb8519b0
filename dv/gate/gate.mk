# Gate-level runs of the small build

include tools/gate.mk

GATE_BUILD ?= $(BUILD)/gate
GATE_SEED ?= 1
# Top-level tests run on the netlist, as test:seed
GATE_TESTS ?= perf_seq_read:27 random_mix:12

# Netlist of make synth-small, the platform's cell models and the project's RAM models
GATE_SYN_DIR = $(SYN_DIR)/$(TOP)_small
GATE_NETLIST = $(GATE_SYN_DIR)/$(TOP).v
GATE_CELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v))
GATE_CELL_KINDS := AO INVBUF OA SEQ SIMPLE
GATE_RAM_MODELS := $(sort $(wildcard rtl/models/*.sv))
GATE_RTL := $(RTL_F) $(shell grep -v '^[-+]' $(RTL_F))

GATE_TB := $(GATE_BUILD)/small/tb
GATE_TB_LIST := $(GATE_BUILD)/small/netlist.f
GATE_VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -j $(TB_JOBS) \
               --top-module $(TOP) -f $(abspath $(GATE_TB_LIST)) -o tb

GATE_RESET_DIR := $(GATE_BUILD)/reset
GATE_RESET_TB := dv/gate/tb_gate_reset.sv

.PHONY: gate-check gate-test gate-list gate-reset gate-tb

gate-check:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@for kind in $(GATE_CELL_KINDS); do \
	  ls $(GATE_CELL_DIR)/asap7sc7p5t_$${kind}_RVT_*.v > /dev/null 2>&1 || \
	    { echo "gate: no $$kind cell models in $(GATE_CELL_DIR)"; exit 1; }; \
	done
	@for tool in $(GATE_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "gate: $$tool is not on the path"; exit 1; }; \
	done

# Synthesize the small build again when the RTL is newer than its netlist
$(GATE_NETLIST): $(GATE_RTL) $(SYN_SDC)
	@echo "gate: netlist missing or older than the RTL, running synth-small"
	@$(MAKE) --no-print-directory synth-small

# C++ harness around the netlist
$(GATE_TB): $(GATE_NETLIST) $(TB_SOURCES) $(TB_HEADERS) $(TB_GEN) $(GATE_RAM_MODELS)
	@test "$$(cat $(GATE_SYN_DIR)/status)" = 0 || { echo "gate: the last synthesis failed"; exit 1; }
	@mkdir -p $(@D)
	@printf '%s\n' $(abspath $(GATE_NETLIST) $(GATE_CELL_MODELS) $(GATE_RAM_MODELS)) > $(GATE_TB_LIST)
	@echo "gate: building the harness around $(GATE_NETLIST), log in $(@D)/build.log"
	@start=$$(date +%s); \
	$(GATE_VERILATE) $(GATE_VFLAGS) --Mdir $(@D) \
	  -CFLAGS "$(TB_CFLAGS) -DTB_NUM_SUBCH=1 -DTB_NUM_RANKS=1 -DTB_DATA_BYTES=32" $(abspath $(TB_SOURCES)) \
	  > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; echo "gate: harness build failed"; exit 1; }; \
	echo "gate: harness built in $$(( $$(date +%s) - start )) s"

gate-tb: gate-check $(GATE_TB)

# Top-level tests on the netlist, each timed
gate-test: gate-tb
	@mkdir -p $(GATE_BUILD)/logs
	@echo "gate-test: RTL of commit $$(git rev-parse --short HEAD), netlist $(GATE_NETLIST)"
	@passed=0; failed=0; \
	for run in $(GATE_TESTS); do \
	  test=$${run%%:*}; seed=$${run#*:}; log=$(GATE_BUILD)/logs/$$test.$$seed.log; \
	  echo "gate-test: $$test seed $$seed"; \
	  start=$$(date +%s); \
	  { $(GATE_TB) --test $$test --seed $$seed; echo $$? > $$log.status; } 2>&1 | tee $$log; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ "$$(cat $$log.status)" = 0 ] && grep -q '^PASS' $$log; then \
	    passed=$$((passed + 1)); echo "gate-test: $$test passed in $$seconds s"; \
	  else \
	    failed=$$((failed + 1)); echo "gate-test: $$test failed after $$seconds s, see $$log"; \
	  fi; \
	done; \
	echo "gate-test: $$passed passed, $$failed failed"; [ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# Every small-build line of the test list on the netlist, with the lines of
# the simulator's harness
gate-list: gate-tb
	@awk '$$1 !~ /^#/ && $$2 == "small"' dv/tests/tests.txt > $(GATE_BUILD)/small_list.txt
	@echo "gate-list: RTL of commit $$(git rev-parse --short HEAD), $$(wc -l < $(GATE_BUILD)/small_list.txt) lines"
	@start=$$(date +%s); \
	TB_BUILD=$(GATE_BUILD) TB_HARNESS=simulator TB_JOBS=$(TB_JOBS) TB_LOGS=$(GATE_BUILD)/list_logs \
	  dv/tb/run_tests.sh $(GATE_BUILD)/small_list.txt; status=$$?; \
	echo "gate-list: took $$(( $$(date +%s) - start )) s"; exit $$status

# Reset from X on the netlist and on the RTL of the small build
gate-reset: gate-check $(GATE_NETLIST)
	@test "$$(cat $(GATE_SYN_DIR)/status)" = 0 || { echo "gate: the last synthesis failed"; exit 1; }
	@mkdir -p $(GATE_RESET_DIR)
	@printf '%s\n' rtl/qz_pkg.sv $(abspath $(GATE_NETLIST)) $(GATE_CELL_MODELS) $(GATE_RAM_MODELS) \
	  $(GATE_RESET_TB) > $(GATE_RESET_DIR)/netlist.f
	@printf '%s\n' "-f $(RTL_F)" $(GATE_RAM_MODELS) $(GATE_RESET_TB) > $(GATE_RESET_DIR)/rtl.f
	@echo "gate-reset: RTL of commit $$(git rev-parse --short HEAD), netlist $(GATE_NETLIST)"
	@passed=0; failed=0; \
	for design in netlist rtl; do \
	  log=$(GATE_RESET_DIR)/$$design.log; gate=$$([ $$design = netlist ] && echo 1 || echo 0); \
	  start=$$(date +%s); \
	  { $(call GATE_SIM_RUN,$(GATE_RESET_DIR)/$$design.f,tb_gate_reset,$(GATE_SEED),GATE=$$gate); \
	    echo $$? > $$log.status; } 2>&1 | tee $$log | grep -E '^(gate-reset|PASS|FAIL|ERROR)'; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ "$$(cat $$log.status)" = 0 ] && grep -q '^PASS' $$log; then \
	    passed=$$((passed + 1)); echo "gate-reset: $$design passed in $$seconds s"; \
	  else \
	    failed=$$((failed + 1)); echo "gate-reset: $$design failed after $$seconds s, see $$log"; \
	  fi; \
	done; \
	echo "gate-reset: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Quezon-DMC build and test

SHELL := /bin/bash
TOP := qz_dmc
BUILD ?= build
RTL_F := rtl/qz_dmc.f
SIM_F := rtl/qz_dmc_sim.f
BUILDS := large small
PARAMS_large := -GNUM_SUBCH=2 -GNUM_RANKS=2 -GAXI_DATA_W=512
PARAMS_small := -GNUM_SUBCH=1 -GNUM_RANKS=1 -GAXI_DATA_W=256
PYTHON ?= python3
SEED ?= 1

include tools/tools.mk

TB_BUILD ?= $(BUILD)/tb
TB_SIM_BUILD := $(BUILD)/tb-sim
TB_RTL_F := $(SIM_F)
TB_JOBS ?= 4
include dv/tb/tb.mk
include dv/model/model.mk

.PHONY: all lint lint-verilator lint-slang lint-format elab test mutants model random-long clean adr-during-sweep perf-rh rh-overflow-long tb-long \
        formal formal-long \
        test-hmatrix test-ecc test-phy-if test-fe-fifo test-recovery test-wq test-scrub test-sched test-rh test-top test-top-verilator tb-build-sim

all: lint elab test

# Lint each build with Verilator and slang, and check the layout of every RTL file
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@$(foreach build,$(BUILDS),echo "lint: Verilator, $(build) build" && \
	  verilator --lint-only -Wall rtl/lint_waivers.vlt -f $(SIM_F) --top-module $(TOP) \
	    $(PARAMS_$(build)) && ) echo "lint: Verilator clean"

lint-slang:
	@$(foreach build,$(BUILDS),echo "lint: slang, $(build) build" && \
	  slang -q -f $(SIM_F) --top $(TOP) $(subst -G,-G ,$(PARAMS_$(build))) && ) \
	  echo "lint: slang clean"

lint-format:
	@command -v verible-verilog-format >/dev/null || { echo "lint: no verible-verilog-format"; exit 1; }
	@status=0; \
	for file in rtl/*.sv rtl/models/*.sv; do \
	  if ! verible-verilog-format --verify $$file >/dev/null 2>&1; then \
	    echo "lint: $$file is not laid out as verible-verilog-format lays it out"; \
	    verible-verilog-format $$file 2>&1 | diff $$file - | head -n 20; \
	    status=1; \
	  fi; \
	done; \
	[ $$status -eq 0 ] && echo "lint: every RTL file formatted"; exit $$status

# Elaborate each build for synthesis
elab:
	@$(foreach build,$(BUILDS),echo "elab: $(build) build" && \
	  $(ELAB_CHECK) $(PARAMS_$(build)) -f $(RTL_F) && ) echo "elab: both builds clean"

# Self-checking tests; dv/run_suite.sh runs the targets below, SUITE_JOBS at a
# time, and counts each unit testbench, proof, self-test and top-level run as
# one test. The generated columns are made first because several targets share them.
SUITE_JOBS ?= 1

test: $(TB_GEN)
	@SUITE_JOBS=$(SUITE_JOBS) dv/run_suite.sh test-hmatrix test-ecc test-phy-if test-fe-fifo test-recovery test-wq \
	  test-scrub test-sched test-rh tb-selftest test-model:2 test-top:runs test-top-verilator:runs

# Parity-check matrix proof
$(BUILD)/venv/done:
	$(PYTHON) -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install --quiet --disable-pip-version-check galois
	touch $@

test-hmatrix: $(BUILD)/venv/done
	$(BUILD)/venv/bin/python dv/ecc/check_hmatrix.py

# Unit testbenches on the simulator
test-ecc:
	$(call SIM_RUN,dv/unit/ecc/tb_qz_ecc.f,tb_qz_ecc,$(SEED),qz_ecc_dec)

test-wq:
	$(call SIM_RUN,dv/unit/wq/tb_qz_wq.f,tb_qz_wq,$(SEED),qz_wq)

test-scrub:
	$(call SIM_RUN,dv/unit/scrub/tb_qz_scrub.f,tb_qz_scrub,$(SEED),qz_scrub)

test-sched:
	$(call SIM_RUN,dv/unit/sched/sched.f,tb_sched,$(SEED),qz_sched)

test-phy-if:
	$(call SIM_RUN,dv/unit/ecc/tb_qz_phy_if.f,tb_qz_phy_if,$(SEED),qz_phy_if)

test-fe-fifo:
	$(call SIM_RUN,dv/unit/fe_fifo/tb_qz_fe_fifo.f,tb_qz_fe_fifo,$(SEED),qz_fe_fifo)

# Unit testbench run once per seed, each from a random start state, with the
# results added up: $(1) name, $(2) file list, $(3) top, $(4) unit, $(5) seeds
define SEEDED_RUN
	@mkdir -p $(BUILD)/$(1)
	@passed=0; failed=0; \
	for seed in $(5); do \
	  log=$(BUILD)/$(1)/seed_$$seed.log; \
	  echo "test-$(1): seed $$seed"; \
	  { $(call SIM_RUN,$(2),$(3),$$seed,$(4)) +seed=$$seed; echo $$? >$$log.status; } 2>&1 | \
	    tee $$log | grep -E '^(test |ERROR|[0-9]+ passed)'; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
	  [ -n "$$line" ] || line="0 passed, 1 failed"; \
	  seed_passed=$${line%% passed*}; seed_failed=$${line#*, }; seed_failed=$${seed_failed%% failed*}; \
	  [ "$$(cat $$log.status)" = 0 ] || [ $$seed_failed -ne 0 ] || seed_failed=1; \
	  passed=$$((passed + seed_passed)); failed=$$((failed + seed_failed)); \
	done; \
	echo "test-$(1): $$passed passed, $$failed failed"; [ $$failed -eq 0 ]
endef

RECOVERY_SEEDS ?= 1 2 3 4
RH_SEEDS ?= 1 2 3

test-recovery:
	$(call SEEDED_RUN,recovery,dv/unit/recovery/tb_qz_recovery.f,tb_qz_recovery,qz_recovery,$(RECOVERY_SEEDS))

test-rh:
	$(call SEEDED_RUN,rh,dv/unit/rh/tb_qz_rh.f,tb_qz_rh,qz_rh,$(RH_SEEDS))

# Top-level tests on both builds, with the harness built by the simulator and
# by Verilator, which also serves line and branch coverage. The two builds of
# the Verilator harness are made side by side, because each takes minutes.
tb-build-sim:
	@$(MAKE) --no-print-directory TB_BUILD=$(TB_SIM_BUILD) VERILATE="$(SIM_VERILATE)" tb-build

test-top:
	@$(MAKE) --no-print-directory TB_BUILD=$(TB_SIM_BUILD) VERILATE="$(SIM_VERILATE)" tb-test

test-top-verilator:
	@rm -f $(COVER_TOP_DIR)/done; mkdir -p $(BUILD)/tb
	@$(MAKE) --no-print-directory -j2 TB_BUILD=$(BUILD)/tb VERILATE=verilator TB_COVERAGE=1 tb-test | \
	  tee $(BUILD)/tb/suite.log; status=$${PIPESTATUS[0]}; \
	  mkdir -p $(COVER_TOP_DIR); \
	  grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/tb/suite.log | tail -n 1 >$(COVER_TOP_DIR)/done; \
	  exit $$status

# Line, branch and cover-point coverage
# The top-level share comes from the Verilator run of the suite above, which is
# built with coverage. It is run here only when its results are missing or older
# than its harness. The unit testbenches are built again with coverage here,
# because the simulator counts none.
COVER_BUILD := $(BUILD)/cover
COVER_TOP_DIR := $(BUILD)/tb/coverage
COVER_UNITS := ecc phy-if recovery wq scrub sched rh
COVER_VFLAGS := --binary --timing --assert --coverage-line --coverage-user --x-assign unique \
                --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j $(TB_JOBS) \
                --output-split-cfuncs 2000 -CFLAGS -O1
COVER_ecc := dv/unit/ecc/tb_qz_ecc.f tb_qz_ecc 1
COVER_phy-if := dv/unit/ecc/tb_qz_phy_if.f tb_qz_phy_if 1
COVER_recovery := dv/unit/recovery/tb_qz_recovery.f tb_qz_recovery $(RECOVERY_SEEDS)
COVER_wq := dv/unit/wq/tb_qz_wq.f tb_qz_wq 1
COVER_scrub := dv/unit/scrub/tb_qz_scrub.f tb_qz_scrub 1
COVER_sched := dv/unit/sched/sched.f tb_sched 1
COVER_rh := dv/unit/rh/tb_qz_rh.f tb_qz_rh $(RH_SEEDS)

.PHONY: coverage cover-top cover-units $(addprefix cover-,$(COVER_UNITS))

cover-top:
	@$(MAKE) --no-print-directory -j2 TB_BUILD=$(BUILD)/tb VERILATE=verilator TB_COVERAGE=1 tb-build
	@stamp=$(COVER_TOP_DIR)/done; \
	if [ -f $$stamp ] && [ $$stamp -nt $(BUILD)/tb/large/tb ] && [ $$stamp -nt $(BUILD)/tb/small/tb ] && \
	   [ $$stamp -nt dv/tests/tests.txt ]; then \
	  echo "cover-top: using the results of the last run of the suite"; \
	else \
	  $(MAKE) --no-print-directory test-top-verilator; \
	fi

# Unit testbench built and run with coverage, once per seed. Its counts are
# kept until a file of its list changes.
$(addprefix cover-,$(COVER_UNITS)): cover-%:
	@set -- $(COVER_$*); list=$$1; top=$$2; shift 2; \
	dir=$(COVER_BUILD)/unit/$*; stamp=$$dir/done; \
	sources="$$list $$(grep -v '^[+-]' $$list)"; \
	if [ -f $$stamp ] && [ -z "$$(find $$sources -newer $$stamp)" ]; then \
	  echo "cover-$*: counts are up to date"; exit 0; \
	fi; \
	rm -rf $$dir/*.dat $$stamp; mkdir -p $$dir; \
	echo "cover-$*: building $$top with coverage"; \
	verilator $(COVER_VFLAGS) -f $$list --top-module $$top --Mdir $$dir/obj -o tb >$$dir/build.log 2>&1 || \
	  { tail -n 20 $$dir/build.log; echo "cover-$*: build failed, see $$dir/build.log"; exit 1; }; \
	status=0; \
	for seed in "$$@"; do \
	  $$dir/obj/tb +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$$dir/seed_$$seed.dat >$$dir/seed_$$seed.log 2>&1; \
	  result=$$?; line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$dir/seed_$$seed.log | tail -n 1); \
	  echo "cover-$*: seed $$seed exit status $$result, $${line:-no result line}"; \
	  [ $$result -eq 0 ] && [ -f $$dir/seed_$$seed.dat ] || status=1; \
	done; \
	[ $$status -eq 0 ] && touch $$stamp; exit $$status

cover-units: $(addprefix cover-,$(COVER_UNITS))

coverage: cover-top $(addprefix cover-,$(COVER_UNITS))
	@echo "coverage: top-level suite $$(cat $(COVER_TOP_DIR)/done 2>/dev/null || echo 'not run')"
	@grep -qE '^[0-9]+ passed, 0 failed' $(COVER_TOP_DIR)/done
	@ls $(COVER_TOP_DIR)/*.dat >/dev/null
	@mkdir -p $(COVER_BUILD)
	verilator_coverage --write $(COVER_BUILD)/merged.dat $(COVER_TOP_DIR)/*.dat $(COVER_BUILD)/unit/*/*.dat
	@rm -rf $(COVER_BUILD)/annotated
	@verilator_coverage --annotate $(COVER_BUILD)/annotated $(COVER_BUILD)/merged.dat >/dev/null
	@$(PYTHON) dv/cover/report.py $(COVER_BUILD)/merged.dat --exclusions dv/cover/exclusions.txt \
	  --checkers dv/cover/qz_cover.sv | tee $(COVER_BUILD)/report.txt; exit $${PIPESTATUS[0]}

# Mutants of the units whose own tests pass
mutants:
	@dv/mutants/run.sh --ci

# Long seeds of the full-feature random test on both builds, outside CI
RANDOM_LONG_SEEDS ?= 53
random-long:
	@$(MAKE) --no-print-directory LONG_BUILD=large tb-long
	@$(MAKE) --no-print-directory LONG_BUILD=small tb-long
	@mkdir -p $(LONG_TB_BUILD)/logs; passed=0; failed=0; \
	for build in large small; do \
	  for seed in $(RANDOM_LONG_SEEDS); do \
	    log=$(LONG_TB_BUILD)/logs/random_all_long.$$build.$$seed.log; \
	    echo "random-long: $$build build, seed $$seed"; \
	    if $(LONG_TB_BUILD)/$$build/tb --test random_all_long --seed $$seed >$$log 2>&1; then \
	      passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	    grep -E '^(PASS|FAIL)' $$log || echo "FAIL random_all_long seed=$$seed: no result line, see $$log"; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Protocol models, outside CI
model:
	MODEL_BUILD_DIR=$(abspath $(BUILD))/model dv/protocol/run_models.sh

# Long runs, outside CI (LONG_BUILD is large or small). Each takes longer
# than the watchdog and cycle limits of a CI test allow.
LONG_BUILD ?= large
LONG_TB_BUILD ?= $(BUILD)/tb-long
LONG_TB := $(LONG_TB_BUILD)/$(LONG_BUILD)/tb
LONG_LOGS := $(LONG_TB_BUILD)/logs

# Harness of the long runs
# Build the Verilator harness with its assertions and checkers but without
# coverage, at -O2. It runs about one and a half times as fast as the coverage
# harness of make test. The functions are cut only to build it four times
# faster, and two threads ran slower on the shared machine.
LONG_VERILATE := verilator --output-split-cfuncs 2000

tb-long:
	@$(MAKE) --no-print-directory TB_BUILD=$(LONG_TB_BUILD) VERILATE="$(LONG_VERILATE)" TB_COVERAGE= \
	  TB_JOBS=2 $(LONG_TB)

adr-during-sweep: tb-long
	@mkdir -p $(LONG_LOGS)
	$(LONG_TB) --test adr_during_sweep --seed 84 --hang-cycles 4000000 --max-cycles 8000000 | \
	  tee $(LONG_LOGS)/adr_during_sweep.$(LONG_BUILD).84.log; exit $${PIPESTATUS[0]}

perf-rh: tb-long
	@mkdir -p $(LONG_LOGS)
	$(LONG_TB) --test perf_rh_window --seed 85 --max-cycles 25000000 | \
	  tee $(LONG_LOGS)/perf_rh_window.$(LONG_BUILD).85.log; exit $${PIPESTATUS[0]}

rh-overflow-long: tb-long
	@mkdir -p $(LONG_LOGS)
	$(LONG_TB) --test rh_table_overflow_long --seed 62 | \
	  tee $(LONG_LOGS)/rh_table_overflow_long.$(LONG_BUILD).62.log; exit $${PIPESTATUS[0]}

clean:
	rm -rf $(BUILD)

print-tools:
	@echo $(TEAM_TOOLS)

# Formal proofs of the unit checkers at small sizes; the deeper bounded runs
# of formal-long take longer than CI allows
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 420

formal:
	@dv/formal/run_formal.sh --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) --build $(BUILD)/formal dv/formal/jobs.txt

formal-long:
	@dv/formal/run_formal.sh --jobs $(FORMAL_JOBS) --timeout 3600 --build $(BUILD)/formal-long dv/formal/jobs_long.txt

# Synthesis and layout, outside CI
-include syn/syn.mk

# Gate-level runs, outside CI
include dv/gate/gate.mk

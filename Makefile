# Quezon-DMC build and test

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

.PHONY: all lint lint-verilator lint-slang elab test mutants model random-long clean adr-during-sweep perf-rh \
        formal formal-long \
        test-hmatrix test-ecc test-phy-if test-recovery test-wq test-scrub test-sched test-rh test-top test-top-verilator tb-build-sim

all: lint elab test

# Lint each build with Verilator and slang
lint: lint-verilator lint-slang

lint-verilator:
	@$(foreach build,$(BUILDS),echo "lint: Verilator, $(build) build" && \
	  verilator --lint-only -Wall rtl/lint_waivers.vlt -f $(SIM_F) --top-module $(TOP) \
	    $(PARAMS_$(build)) && ) echo "lint: Verilator clean"

lint-slang:
	@$(foreach build,$(BUILDS),echo "lint: slang, $(build) build" && \
	  slang -q -f $(SIM_F) --top $(TOP) $(subst -G,-G ,$(PARAMS_$(build))) && ) \
	  echo "lint: slang clean"

# Elaborate each build for synthesis
elab:
	@$(foreach build,$(BUILDS),echo "elab: $(build) build" && \
	  $(ELAB_CHECK) $(PARAMS_$(build)) -f $(RTL_F) && ) echo "elab: both builds clean"

# Self-checking tests; dv/run_suite.sh runs the targets below and adds up their results
test:
	@dv/run_suite.sh test-hmatrix test-ecc test-phy-if test-recovery test-wq test-scrub test-sched test-rh tb-selftest test-model test-top test-top-verilator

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
# by Verilator, which also serves line and branch coverage
tb-build-sim:
	@$(MAKE) --no-print-directory TB_BUILD=$(TB_SIM_BUILD) VERILATE="$(SIM_VERILATE)" tb-build

test-top:
	@$(MAKE) --no-print-directory TB_BUILD=$(TB_SIM_BUILD) VERILATE="$(SIM_VERILATE)" tb-test

test-top-verilator:
	@$(MAKE) --no-print-directory TB_BUILD=$(BUILD)/tb VERILATE=verilator tb-test

# Mutants of the units whose own tests pass
mutants:
	@dv/mutants/run.sh --ci

# Long seeds of the full-feature random test on both builds, outside CI
RANDOM_LONG_SEEDS ?= 53
random-long: tb-build
	@mkdir -p $(TB_BUILD)/logs; passed=0; failed=0; \
	for build in large small; do \
	  for seed in $(RANDOM_LONG_SEEDS); do \
	    log=$(TB_BUILD)/logs/random_all_long.$$build.$$seed.log; \
	    echo "random-long: $$build build, seed $$seed"; \
	    if $(TB_BUILD)/$$build/tb --test random_all_long --seed $$seed >$$log 2>&1; then \
	      passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	    grep -E '^(PASS|FAIL)' $$log || echo "FAIL random_all_long seed=$$seed: no result line, see $$log"; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Protocol models, outside CI
model:
	MODEL_BUILD_DIR=$(abspath $(BUILD))/model dv/protocol/run_models.sh

# Long runs, outside CI, on the large build of the Verilator harness. Each
# takes longer than the watchdog and cycle limits of a CI test allow.
LONG_TB := $(BUILD)/tb/large/tb

adr-during-sweep:
	@$(MAKE) --no-print-directory TB_BUILD=$(BUILD)/tb VERILATE=verilator $(LONG_TB)
	$(LONG_TB) --test adr_during_sweep --seed 84 --hang-cycles 4000000 --max-cycles 8000000

perf-rh:
	@$(MAKE) --no-print-directory TB_BUILD=$(BUILD)/tb VERILATE=verilator $(LONG_TB)
	$(LONG_TB) --test perf_rh_window --seed 85 --max-cycles 25000000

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

# Top-level testbench build and run

VERILATE ?= verilator
TB_BUILD ?= build/tb
TB_RTL_F ?= rtl/qz_dmc.f
TB_CXX ?= g++
TB_JOBS ?= 2
# Harness named by the list lines that run on one harness only
TB_HARNESS ?= $(if $(filter verilator,$(notdir $(firstword $(VERILATE)))),verilator,simulator)

TB_DIR := dv/tb
TB_SOURCES := $(filter-out %selftest.cpp,$(wildcard $(TB_DIR)/*.cpp) $(wildcard dv/model/*.cpp)) \
              $(wildcard dv/tests/*.cpp)
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) $(wildcard dv/model/*.h) $(wildcard include/*.h)
TB_RTL := $(TB_RTL_F) $(wildcard rtl/*.sv rtl/*.f rtl/models/*.sv dv/formal/*_check.sv dv/formal/*_bind.sv dv/formal/*.f)
TB_GEN := $(TB_BUILD)/gen/qz_ecc_cols.inc
TB_INCLUDES := -I$(abspath $(TB_DIR)) -I$(abspath dv/model) -I$(abspath include) -I$(abspath $(TB_BUILD)/gen)
TB_CFLAGS := -O2 -std=c++17 -Wall $(TB_INCLUDES)
TB_VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -j $(TB_JOBS) --top-module qz_dmc \
             -f $(abspath $(TB_RTL_F)) -o tb
TB_SMALL_PARAMS := -GNUM_SUBCH=1 -GNUM_RANKS=1 -GAXI_DATA_W=256

# Coverage build: line and branch coverage, and the cover checkers of dv/cover
TB_COVERAGE ?=
TB_COVER_F := dv/cover/cover.f
TB_COVER_DIR := $(TB_BUILD)/coverage
ifneq ($(TB_COVERAGE),)
# Coverage counters split some combinational blocks, which only costs speed.
# The counters also make the evaluation functions long enough to take the
# compiler over half an hour each at -O2, so they are cut into smaller
# functions and compiled at -O1.
TB_VFLAGS += --coverage-line --coverage-user -Wno-UNOPTFLAT --output-split-cfuncs 2000 \
             -f $(abspath $(TB_COVER_F))
TB_CFLAGS += -O1
TB_RTL += $(TB_COVER_F) $(wildcard dv/cover/*.sv)
endif

.PHONY: tb-build tb-selftest tb-test

# Parity-check columns from the generator
$(TB_GEN): rtl/gen_qz_ecc_pkg.py $(TB_DIR)/ecc_columns.py
	mkdir -p $(@D)
	python3 rtl/gen_qz_ecc_pkg.py --out $(TB_BUILD)/gen/qz_ecc_pkg.sv
	python3 $(TB_DIR)/ecc_columns.py $(TB_BUILD)/gen/qz_ecc_pkg.sv $@

# Both builds of the DUT with the harness
$(TB_BUILD)/large/tb: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL) $(TB_GEN)
	$(VERILATE) $(TB_VFLAGS) --Mdir $(TB_BUILD)/large \
	  -CFLAGS "$(TB_CFLAGS) -DTB_NUM_SUBCH=2 -DTB_NUM_RANKS=2 -DTB_DATA_BYTES=64" $(abspath $(TB_SOURCES))

$(TB_BUILD)/small/tb: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL) $(TB_GEN)
	$(VERILATE) $(TB_VFLAGS) $(TB_SMALL_PARAMS) --Mdir $(TB_BUILD)/small \
	  -CFLAGS "$(TB_CFLAGS) -DTB_NUM_SUBCH=1 -DTB_NUM_RANKS=1 -DTB_DATA_BYTES=32" $(abspath $(TB_SOURCES))

tb-build: $(TB_BUILD)/large/tb $(TB_BUILD)/small/tb

# Reference model and AXI master checked against each other, no DUT
$(TB_BUILD)/selftest: $(TB_DIR)/selftest.cpp $(TB_DIR)/axi_master.cpp $(TB_DIR)/axi_master.h \
                      dv/model/ref_model.cpp dv/model/ref_model.h $(TB_GEN)
	$(TB_CXX) $(TB_CFLAGS) -Wextra -o $@ $(TB_DIR)/selftest.cpp $(TB_DIR)/axi_master.cpp dv/model/ref_model.cpp

tb-selftest: $(TB_BUILD)/selftest
	$(TB_BUILD)/selftest

tb-test: tb-build
	TB_BUILD=$(TB_BUILD) TB_JOBS=$(TB_JOBS) TB_HARNESS=$(TB_HARNESS) \
	  TB_COVER_DIR=$(if $(TB_COVERAGE),$(TB_COVER_DIR)) $(TB_DIR)/run_tests.sh dv/tests/tests.txt

# Device model and reference model self-tests, run without the design

MODEL_BUILD := $(BUILD)/model-selftest
MODEL_CFLAGS := -O2 -std=c++17 -Wall -Wextra -Idv/model -I$(TB_BUILD)/gen
MODEL_DDR5 := dv/model/ddr5_model.cpp dv/model/ddr5_data.cpp
MODEL_REF := dv/model/ref_model.cpp dv/model/ref_regs.cpp dv/model/adr_bound.cpp

.PHONY: test-model

$(MODEL_BUILD)/ddr5_selftest: dv/model/ddr5_selftest.cpp $(MODEL_DDR5) $(wildcard dv/model/ddr5_*.h)
	mkdir -p $(@D)
	$(TB_CXX) $(MODEL_CFLAGS) -o $@ dv/model/ddr5_selftest.cpp $(MODEL_DDR5)

$(MODEL_BUILD)/ref_selftest: dv/model/ref_selftest.cpp $(MODEL_REF) $(wildcard dv/model/ref_*.h) \
                             dv/model/adr_bound.h $(TB_GEN)
	mkdir -p $(@D)
	$(TB_CXX) $(MODEL_CFLAGS) -o $@ dv/model/ref_selftest.cpp $(MODEL_REF)

$(MODEL_BUILD)/power_selftest: dv/model/power_selftest.cpp dv/model/ref_power.cpp $(MODEL_REF) \
                              $(wildcard dv/model/ref_*.h) dv/model/adr_bound.h $(TB_GEN)
	mkdir -p $(@D)
	$(TB_CXX) $(MODEL_CFLAGS) -o $@ dv/model/power_selftest.cpp dv/model/ref_power.cpp $(MODEL_REF)

test-model: $(MODEL_BUILD)/ddr5_selftest $(MODEL_BUILD)/ref_selftest $(MODEL_BUILD)/power_selftest
	@status=0; \
	for test in ddr5_selftest ref_selftest power_selftest; do \
	  echo "model: $$test"; \
	  $(MODEL_BUILD)/$$test > $(MODEL_BUILD)/$$test.log || status=1; \
	  grep -v '^PASS' $(MODEL_BUILD)/$$test.log; \
	done; \
	cat $(MODEL_BUILD)/ddr5_selftest.log $(MODEL_BUILD)/ref_selftest.log $(MODEL_BUILD)/power_selftest.log | \
	  awk '/^[0-9]+ passed, [0-9]+ failed/ {p += $$1; f += $$3} END {printf "model: %d passed, %d failed\n", p, f}'; \
	exit $$status

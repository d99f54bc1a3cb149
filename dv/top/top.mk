# Top-level testbench: reference model, harness and tests of sl_top.
TOP_BUILD := $(BUILD)/top
TOP_SEED ?= 1
TOP_SOURCES := $(abspath dv/top/sl_top_test.cpp dv/top/sl_harness.cpp dv/model/sl_model.cpp)
TOP_CASES := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/tests/cases/*/network.txt)))))
TOP_TESTS ?= model_self uc1_l8_a3 uc1_l16 fast_commands inputs lock_loss orbit_min orbit_3564 orbit_4081 uc4_full \
	reset_rst_n reset_link reset_counter uc4 $(addprefix case:,$(TOP_CASES))
TOP_SIM_F := $(if $(shell grep -s macros/sim.f rtl/sl.f),,-f rtl/macros/sim.f)
VL_TOP_FLAGS := --cc --exe --build -O2 -j 4 --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style
# Link-time optimization lets GCC specialize the assertion-control queries of
# the Verilator runtime, which otherwise take about a fifth of the run time.
VL_TOP_CFLAGS := -std=c++17 -O2 -flto=4 -fipa-cp-clone
VL_TOP_LDFLAGS := -O2 -flto=4 -fipa-cp-clone

.PHONY: top-build top-test

top-build:
	@mkdir -p $(TOP_BUILD)/cases
	$(VERILATOR) $(VL_TOP_FLAGS) -f rtl/sl.f $(TOP_SIM_F) --top-module sl_top \
		-CFLAGS "$(VL_TOP_CFLAGS) -I$(abspath dv/model) -I$(abspath dv/top)" -LDFLAGS "$(VL_TOP_LDFLAGS)" \
		$(TOP_SOURCES) -Mdir $(TOP_BUILD)/obj -o sl_top_test > $(TOP_BUILD)/build.log 2>&1 \
		|| { tail -40 $(TOP_BUILD)/build.log; exit 1; }

# Every test runs in its own process, TOP_JOBS at a time, and a crash or
# time-out counts as a failure.
TOP_JOBS ?= 4

top-test: top-build
	@rm -f $(TOP_BUILD)/*.result
	@printf '%s\n' $(TOP_TESTS) | xargs -P $(TOP_JOBS) -I{} sh -c '\
		t="{}"; log=$(TOP_BUILD)/$$(echo $$t | tr ":" "_").log; \
		if TOP_OUT=$(TOP_BUILD)/cases timeout 1800 $(TOP_BUILD)/obj/sl_top_test $$t $(TOP_SEED) \
			+verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) > $$log 2>&1 \
			&& grep -qx "PASS $$t" $$log; then echo "PASS $$t" | tee $$log.result; \
		else echo "FAIL $$t" | tee $$log.result; tail -n 25 $$log; fi'
	@pass=$$(cat $(TOP_BUILD)/*.result 2>/dev/null | grep -c "^PASS"); \
	fail=$$(( $(words $(TOP_TESTS)) - pass )); \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Top-level testbench: reference model, harness and tests of sl_top.
TOP_BUILD := $(BUILD)/top
TOP_SEEDS ?= 1 2 3
TOP_SEED ?= $(firstword $(TOP_SEEDS))
TOP_SOURCES := $(abspath dv/top/sl_top_test.cpp dv/top/sl_stress_test.cpp dv/top/sl_harness.cpp dv/model/sl_model.cpp)
TOP_CASES := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/tests/cases/*/network.txt)))))
# Longest first, so that no long run starts at the end.
TOP_TESTS ?= uc4_full uc1_l8_a3 uc1_l16 model_self fast_commands inputs lock_loss orbit_min orbit_3564 orbit_4081 \
	reset_rst_n reset_link reset_counter uc4 ring_commit ring_swap sram_scrub commit_sram load_fail reset_commit \
	stress_commit stress_links stress_fcmd stress_regs \
	$(addprefix case:,$(TOP_CASES)) early_orbit_start counter11_restart counter11_reset late_marker
# model_self draws nothing, so it runs on the first seed only.
TOP_RUNS := $(foreach t,$(TOP_TESTS),$(if $(filter model_self,$(t)),$(t)@$(TOP_SEED),$(addprefix $(t)@,$(TOP_SEEDS))))
# Runs on a seed of their own. Seed 7 gives smoke power-up values that only a
# clock edge in reset clears.
TOP_FIXED_RUNS ?= smoke@7
TOP_RUNS += $(TOP_FIXED_RUNS)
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
	$(VERILATOR) $(VL_TOP_FLAGS) -f rtl/sl.f $(TOP_SIM_F) dv/formal/sl_set_track_fv.sv dv/formal/sl_commit_sva_fv.sv \
		--top-module sl_top \
		-CFLAGS "$(VL_TOP_CFLAGS) -I$(abspath dv/model) -I$(abspath dv/top)" -LDFLAGS "$(VL_TOP_LDFLAGS)" \
		$(TOP_SOURCES) -Mdir $(TOP_BUILD)/obj -o sl_top_test > $(TOP_BUILD)/build.log 2>&1 \
		|| { tail -40 $(TOP_BUILD)/build.log; exit 1; }

# Every run is one test on one seed in its own process, TOP_JOBS at a time,
# and a crash or time-out counts as a failure. The encoder cases dump their
# accumulators for encoder-check on the first seed only. A failing run listed
# in the known failures under top-test (by test, or by test@seed) is reported
# and does not fail the target.
TOP_JOBS ?= 4
TOP_KNOWN_FAILURES := dv/known_failures.tsv

top-test: top-build
	@test -f $(TOP_KNOWN_FAILURES) || { echo "missing $(TOP_KNOWN_FAILURES)"; exit 1; }
	@rm -f $(TOP_BUILD)/*.result
	@start=$$(date +%s); \
	printf '%s\n' $(TOP_RUNS) | xargs -P $(TOP_JOBS) -I{} sh -c '\
		run="{}"; t=$${run%@*}; s=$${run##*@}; log=$(TOP_BUILD)/$$(echo $$t | tr ":" "_")_s$$s.log; \
		out=$(TOP_BUILD)/cases; [ "$$s" = "$(TOP_SEED)" ] || out=$(TOP_BUILD)/seed$$s/cases; mkdir -p $$out; \
		begin=$$(date +%s); \
		if TOP_OUT=$$out timeout 1800 $(TOP_BUILD)/obj/sl_top_test $$t $$s \
			+verilator+rand+reset+2 +verilator+seed+$$s > $$log 2>&1 \
			&& grep -qx "PASS $$t" $$log; then r=PASS; else r=FAIL; fi; \
		echo "$$r $$t seed $$s $$(( $$(date +%s) - begin )) s" | tee $$log.result; \
		[ $$r = PASS ] || tail -n 25 $$log'; \
	pass=0; known=0; new=0; \
	for f in $(TOP_BUILD)/*.result; do \
		[ -f $$f ] || continue; \
		set -- $$(cat $$f); r=$$1; t=$$2; s=$$4; \
		listed=$$(awk -F'\t' -v a="$$t" -v b="$$t@$$s" \
			'NR > 1 && $$1 == "top-test" && ($$2 == a || $$2 == b) { print "yes"; exit }' $(TOP_KNOWN_FAILURES)); \
		if [ $$r = PASS ]; then pass=$$((pass + 1)); [ -z "$$listed" ] || echo "passes, still listed as known: $$t seed $$s"; \
		elif [ -n "$$listed" ]; then known=$$((known + 1)); echo "known failure: $$t seed $$s"; \
		else new=$$((new + 1)); fi; \
	done; \
	missing=$$(( $(words $(TOP_RUNS)) - pass - known - new )); \
	echo "$$pass passed, $$known known failures, $$new failed, $$missing without result, $$(( $$(date +%s) - start )) s"; \
	test $$new -eq 0 && test $$missing -eq 0

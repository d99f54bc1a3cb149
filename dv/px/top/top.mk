# Top-level testbench of Shoreline-PX: reference model, harness and tests of sl_px_top.
PX_TOP_BUILD := $(BUILD)/px/top
PX_TOP_SEEDS ?= 1 2 3
PX_TOP_SEED ?= $(firstword $(PX_TOP_SEEDS))
PX_TOP_SOURCES := $(abspath dv/px/top/sl_px_public.vlt dv/px/top/sl_px_tests.cpp dv/px/top/sl_px_protocol_tests.cpp \
	dv/px/top/sl_px_harness.cpp dv/px/top/sl_px_scoreboard.cpp dv/px/model/sl_px_model.cpp)
PX_TOP_HEADERS := $(wildcard dv/px/top/*.h dv/px/model/*.h)
PX_KNOWN_FAILURES := dv/px/known_failures.tsv
# Longest first, so that no long run starts at the end.
PX_TOP_TESTS ?= registers reference saturate orbit orbit_resync fcmd reset quiet latency size_limit busy skip_resync \
	resync_runs full skip_head free_order scoreboard mem_error count_error queue_error bursts resync margin two_runs smoke sustained \
	no_data records start_window count_cycle7 model_self
# model_self draws nothing, so it runs on the first seed only.
PX_TOP_RUNS := $(foreach t,$(PX_TOP_TESTS),$(if $(filter model_self,$(t)),$(t)@$(PX_TOP_SEED),$(addprefix $(t)@,$(PX_TOP_SEEDS))))
VL_PX_TOP_FLAGS := --cc --exe --build -O2 -j 2 --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style
VL_PX_TOP_CFLAGS := -std=c++20 -O2

.PHONY: px-top-build px-top-test

px-top-build:
	@mkdir -p $(PX_TOP_BUILD)
	$(VERILATOR) $(VL_PX_TOP_FLAGS) -f $(PX_F) -f $(PX_SIM_F) --top-module sl_px_top \
		-CFLAGS "$(VL_PX_TOP_CFLAGS) -I$(abspath dv/px/model) -I$(abspath dv/px/top)" \
		$(PX_TOP_SOURCES) -Mdir $(PX_TOP_BUILD)/obj -o sl_px_top_test > $(PX_TOP_BUILD)/build.log 2>&1 \
		|| { tail -40 $(PX_TOP_BUILD)/build.log; exit 1; }

# Every run is one test on one seed in its own process, PX_TOP_JOBS at a
# time. A crash or a time-out counts as a failure. A failing run listed in
# the known failures (by test, or by test@seed) is reported and does not
# fail the target.
PX_TOP_JOBS ?= 4

px-top-test: px-top-build
	@test -f $(PX_KNOWN_FAILURES) || { echo "missing $(PX_KNOWN_FAILURES)"; exit 1; }
	@rm -f $(PX_TOP_BUILD)/*.result
	@start=$$(date +%s); \
	printf '%s\n' $(PX_TOP_RUNS) | xargs -P $(PX_TOP_JOBS) -I{} sh -c '\
		run="{}"; t=$${run%@*}; s=$${run##*@}; log=$(PX_TOP_BUILD)/$${t}_s$$s.log; \
		begin=$$(date +%s); \
		if timeout 1200 $(PX_TOP_BUILD)/obj/sl_px_top_test $$t $$s \
			+verilator+rand+reset+2 +verilator+seed+$$s > $$log 2>&1 \
			&& grep -qx "PASS $$t" $$log; then r=PASS; else r=FAIL; fi; \
		echo "$$r $$t seed $$s $$(( $$(date +%s) - begin )) s" | tee $$log.result; \
		[ $$r = PASS ] || tail -n 12 $$log'; \
	pass=0; known=0; new=0; \
	for f in $(PX_TOP_BUILD)/*.result; do \
		set -- $$(cat $$f); r=$$1; t=$$2; s=$$4; \
		listed=$$(awk -F'\t' -v a="$$t" -v b="$$t@$$s" 'NR > 1 && ($$1 == a || $$1 == b) { print "yes"; exit }' $(PX_KNOWN_FAILURES)); \
		if [ $$r = PASS ]; then pass=$$((pass + 1)); [ -z "$$listed" ] || echo "passes, still listed as known: $$t seed $$s"; \
		elif [ -n "$$listed" ]; then known=$$((known + 1)); echo "known failure: $$t seed $$s"; \
		else new=$$((new + 1)); fi; \
	done; \
	missing=$$(( $(words $(PX_TOP_RUNS)) - pass - known - new )); \
	echo "$$pass passed, $$known known failures, $$new failed, $$missing without result, $$(( $$(date +%s) - start )) s"; \
	test $$new -eq 0 && test $$missing -eq 0

COV_DIR := $(BUILD)/cov
COV_JOBS ?= 4
COV_TIMEOUT ?= 1800
COV_FLAGS := --coverage-line --coverage-user
COV_BIND := dv/cov/sl_cover.sv
COV_EXCLUSIONS := dv/cov/exclusions.tsv
VERILATOR_COVERAGE ?= verilator_coverage
COV_UNITS ?= $(UNITS)

# model_self checks the C++ model alone and never builds the RTL. Under
# coverage uc4_full takes about 13 minutes and was measured to add no line or
# branch over the other tests, so it is left out; COV_TESTS can put it back.
COV_TESTS ?= $(filter-out model_self uc4_full,$(TOP_TESTS))
# Runs start longest first.
COV_LONG := uc4_full uc1_l8_a3 uc1_l16
COV_RUNS = $(addprefix top:,$(filter $(COV_LONG),$(COV_TESTS)) $(filter-out $(COV_LONG),$(COV_TESTS))) \
	$(addprefix unit:,$(COV_UNITS))

.PHONY: coverage cov-build cov-run cov-merge cov-report

# cov-run, cov-merge and cov-report repeat one step on the last build.
coverage: cov-build
	@$(COV_RUN)
	@$(COV_MERGE)
	@$(COV_REPORT)

cov-run:
	@$(COV_RUN)

cov-merge:
	@$(COV_MERGE)

cov-report:
	@$(COV_REPORT)

# BUILDS
# The unit testbenches and the harness build side by side, COV_JOBS at a
# time, each with its own -j $(JOBS). The slow-control testbench takes the
# longest, so it starts first, then the harness. Verilator keeps the first
# -j it is given, so the harness build is held to JOBS by --build-jobs and
# --verilate-jobs.
COV_BUILDS = $(filter slow,$(COV_UNITS)) top $(filter-out slow,$(COV_UNITS))
COV_VL_UNIT = $(VERILATOR) $(VL_UNIT_FLAGS) $(COV_FLAGS) -f dv/unit/$$u/files.f $(COV_BIND) \
	--top-module tb_sl_$$u -Mdir $(COV_DIR)/unit/$$u -o tb
COV_VL_TOP = $(VERILATOR) $(VL_TOP_FLAGS) --build-jobs $(JOBS) --verilate-jobs $(JOBS) $(COV_FLAGS) \
	-f rtl/sl.f $(TOP_SIM_F) $(COV_BIND) --top-module sl_top -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/top)" \
	$(TOP_SOURCES) -Mdir $(COV_DIR)/top/obj -o sl_top_test

cov-build:
	@mkdir -p $(COV_DIR)/log $(addprefix $(COV_DIR)/unit/,$(COV_UNITS)) $(COV_DIR)/top
	@printf '%s\n' $(COV_BUILDS) | xargs -P $(COV_JOBS) -I{} sh -c '\
		u={}; log=$(COV_DIR)/log/build_$$u.log; start=$$(date +%s); \
		if [ $$u = top ]; then $(COV_VL_TOP) > $$log 2>&1; else $(COV_VL_UNIT) > $$log 2>&1; fi \
		|| { echo "build $$u failed"; tail -n 40 $$log; exit 1; }; \
		echo "build $$u $$(( $$(date +%s) - start )) s"'

# RUNS
# Every run writes its own data file. A failed run keeps its data for the
# report and fails the target at the end.
COV_RUN = rm -rf $(COV_DIR)/data $(COV_DIR)/run; \
	mkdir -p $(COV_DIR)/data $(COV_DIR)/run $(COV_DIR)/top/cases; \
	printf '%s\n' $(COV_RUNS) | xargs -P $(COV_JOBS) -I{} sh -c '\
		r={}; name=$$(echo $$r | tr ":" "_"); log=$(COV_DIR)/run/$$name.log; start=$$(date +%s); \
		data=+verilator+coverage+file+$(COV_DIR)/data/$$name.dat; \
		case $$r in \
		unit:*) u=$${r\#unit:}; \
			timeout $(COV_TIMEOUT) $(COV_DIR)/unit/$$u/tb +verilator+rand+reset+2 +verilator+seed+7 \
				$$data > $$log 2>&1; \
			grep -q "tb_sl_$$u: PASS" $$log ;; \
		top:*) t=$${r\#top:}; \
			TOP_OUT=$(COV_DIR)/top/cases timeout $(COV_TIMEOUT) $(COV_DIR)/top/obj/sl_top_test $$t $(TOP_SEED) \
				+verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) $$data > $$log 2>&1 \
			&& grep -qx "PASS $$t" $$log ;; \
		esac; \
		if [ $$? -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
		echo "$$verdict $$r" > $(COV_DIR)/run/$$name.result; \
		echo "$$verdict $$r $$(( $$(date +%s) - start )) s"'

# MERGE AND ANNOTATE
COV_MERGE = rm -rf $(COV_DIR)/merged.dat $(COV_DIR)/annotate; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat \
		> $(COV_DIR)/log/merge.log 2>&1 || { cat $(COV_DIR)/log/merge.log; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-all --annotate-min 1 \
		$(COV_DIR)/merged.dat > $(COV_DIR)/log/annotate.log 2>&1 \
		|| { cat $(COV_DIR)/log/annotate.log; exit 1; }

# REPORT
# The report fails on low coverage, a cover point not hit or a missing data
# file, and a failed run fails the target after the report.
COV_REPORT = python3 dv/cov/report.py --merged $(COV_DIR)/merged.dat --annotate $(COV_DIR)/annotate \
	--exclusions $(COV_EXCLUSIONS) --cover $(COV_BIND) --files $(RTL_F) \
	$(foreach r,$(COV_RUNS),--data $(COV_DIR)/data/$(subst :,_,$(r)).dat) \
	| tee $(COV_DIR)/report.txt; status=$${PIPESTATUS[0]}; \
	pass=$$(cat $(COV_DIR)/run/*.result 2>/dev/null | grep -c "^PASS"); \
	fail=$$(( $(words $(COV_RUNS)) - pass )); \
	echo "$$pass passed, $$fail failed"; \
	test $$status -eq 0 && test $$fail -eq 0

PX_COV_DIR := $(BUILD)/px/cov
PX_COV_JOBS ?= 4
PX_COV_TIMEOUT ?= 900
PX_COV_FLAGS := --coverage-line --coverage-user
PX_COV_BIND := dv/px/cov/sl_px_cover.sv
PX_COV_EXCLUSIONS := dv/px/cov/exclusions.tsv
PX_COV_F := $(PX_COV_DIR)/sl_px.f
VERILATOR_COVERAGE ?= verilator_coverage

# Every top-level test on one seed. model_self never builds the RTL.
PX_COV_TESTS ?= $(filter-out model_self,$(PX_TOP_TESTS))
PX_COV_SEED ?= $(PX_TOP_SEED)
# Of the unit testbenches, lane and slow reach what the top-level tests do
# not: a double error in the lane FIFO and a saturating counter. The others
# add only the three-bit branch of the SEC-DED decoder, reached by decoding
# words never written, and the readout testbench took 13 minutes to build
# with coverage.
PX_COV_UNITS ?= lane slow
# The slow-control testbench runs longest, so it starts first.
PX_COV_RUNS = $(addprefix unit:,$(filter slow,$(PX_COV_UNITS))) $(addprefix top:,$(PX_COV_TESTS)) \
	$(addprefix unit:,$(filter-out slow,$(PX_COV_UNITS)))

.PHONY: px-coverage px-cov-files px-cov-build px-cov-run px-cov-merge px-cov-report

# px-cov-run, px-cov-merge and px-cov-report repeat one step on the last build.
px-coverage: px-cov-build
	@$(PX_COV_RUN)
	@$(PX_COV_MERGE)
	@$(PX_COV_REPORT)

px-cov-run:
	@$(PX_COV_RUN)

px-cov-merge:
	@$(PX_COV_MERGE)

px-cov-report:
	@$(PX_COV_REPORT)

# FILE LISTS
# The build takes PX_F with every file under rtl/px that it does not list
# appended, and says which were added. A unit file list that names PX_F is
# copied with the completed list in its place.
px-cov-files:
	@mkdir -p $(PX_COV_DIR)
	@added=$$(for f in $$(find rtl/px -name '*.sv' | sort); do grep -qxF "$$f" $(PX_F) || echo $$f; done); \
		{ cat $(PX_F); for f in $$added; do echo $$f; done; } > $(PX_COV_F); \
		if [ -n "$$added" ]; then echo "px-coverage: not in $(PX_F), added to $(PX_COV_F):" $$added; fi
	@for u in $(PX_COV_UNITS); do \
		test -f dv/px/unit/$$u/files.f || { echo "px-coverage: no unit testbench $$u"; exit 1; }; \
		mkdir -p $(PX_COV_DIR)/unit/$$u; \
		sed 's#^-f $(PX_F)$$#-f $(PX_COV_F)#' dv/px/unit/$$u/files.f > $(PX_COV_DIR)/unit/$$u/files.f; \
	done

# BUILDS
# The harness and the unit testbenches build side by side, PX_COV_JOBS at a
# time, each with -j $(JOBS). Verilator keeps the first -j it is given, so
# the harness build is held to JOBS by --build-jobs and --verilate-jobs.
PX_COV_BUILDS = top $(PX_COV_UNITS)
PX_COV_VL_TOP = $(VERILATOR) $(VL_PX_TOP_FLAGS) --build-jobs $(JOBS) --verilate-jobs $(JOBS) $(PX_COV_FLAGS) \
	-f $(PX_COV_F) -f $(PX_SIM_F) $(PX_COV_BIND) --top-module sl_px_top \
	-CFLAGS "$(VL_PX_TOP_CFLAGS) -I$(abspath dv/px/model) -I$(abspath dv/px/top)" \
	$(PX_TOP_SOURCES) -Mdir $(PX_COV_DIR)/top/obj -o sl_px_top_test
PX_COV_VL_UNIT = $(VERILATOR) $(VL_UNIT_FLAGS) $(PX_COV_FLAGS) -f $(PX_COV_DIR)/unit/$$u/files.f \
	$(PX_COV_BIND) --top-module tb_sl_px_$$u -Mdir $(PX_COV_DIR)/unit/$$u/obj -o tb

px-cov-build: px-cov-files
	@mkdir -p $(PX_COV_DIR)/log $(PX_COV_DIR)/top
	@printf '%s\n' $(PX_COV_BUILDS) | xargs -P $(PX_COV_JOBS) -I{} sh -c '\
		u={}; log=$(PX_COV_DIR)/log/build_$$u.log; start=$$(date +%s); \
		if [ $$u = top ]; then $(PX_COV_VL_TOP) > $$log 2>&1; else $(PX_COV_VL_UNIT) > $$log 2>&1; fi \
		|| { echo "build $$u failed"; tail -n 40 $$log; exit 1; }; \
		echo "build $$u $$(( $$(date +%s) - start )) s"'

# RUNS
# Every run writes its own data file. A failed run keeps its data for the
# report. As in px-top-test, a failure listed in the known failures (by test,
# or by test@seed) is reported, and any other fails the target at the end.
PX_COV_RUN = rm -rf $(PX_COV_DIR)/data $(PX_COV_DIR)/run; \
	mkdir -p $(PX_COV_DIR)/data $(PX_COV_DIR)/run; \
	test -f $(PX_KNOWN_FAILURES) || { echo "missing $(PX_KNOWN_FAILURES)"; exit 1; }; \
	printf '%s\n' $(PX_COV_RUNS) | xargs -P $(PX_COV_JOBS) -I{} sh -c '\
		r={}; name=$$(echo $$r | tr ":" "_"); log=$(PX_COV_DIR)/run/$$name.log; start=$$(date +%s); \
		data=+verilator+coverage+file+$(PX_COV_DIR)/data/$$name.dat; \
		case $$r in \
		unit:*) u=$${r\#unit:}; \
			timeout $(PX_COV_TIMEOUT) $(PX_COV_DIR)/unit/$$u/obj/tb +verilator+rand+reset+2 +verilator+seed+7 \
				$$data > $$log 2>&1; \
			grep -q "tb_sl_px_$$u: PASS" $$log ;; \
		top:*) t=$${r\#top:}; \
			timeout $(PX_COV_TIMEOUT) $(PX_COV_DIR)/top/obj/sl_px_top_test $$t $(PX_COV_SEED) \
				+verilator+rand+reset+2 +verilator+seed+$(PX_COV_SEED) $$data > $$log 2>&1 \
			&& grep -qx "PASS $$t" $$log ;; \
		esac; \
		if [ $$? -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
		echo "$$verdict $$r" > $(PX_COV_DIR)/run/$$name.result; \
		echo "$$verdict $$r $$(( $$(date +%s) - start )) s"'

# MERGE AND ANNOTATE
PX_COV_MERGE = rm -rf $(PX_COV_DIR)/merged.dat $(PX_COV_DIR)/annotate; \
	$(VERILATOR_COVERAGE) --write $(PX_COV_DIR)/merged.dat $(PX_COV_DIR)/data/*.dat \
		> $(PX_COV_DIR)/log/merge.log 2>&1 || { cat $(PX_COV_DIR)/log/merge.log; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(PX_COV_DIR)/annotate --annotate-all --annotate-min 1 \
		$(PX_COV_DIR)/merged.dat > $(PX_COV_DIR)/log/annotate.log 2>&1 \
		|| { cat $(PX_COV_DIR)/log/annotate.log; exit 1; }

# REPORT
# The report fails on low coverage, a cover point not hit, a missing or
# unparsed data file or a wrong exclusion. A run failure not listed as known
# fails the target after the report.
PX_COV_REPORT = python3 dv/px/cov/report.py --merged $(PX_COV_DIR)/merged.dat \
	--exclusions $(PX_COV_EXCLUSIONS) --cover $(PX_COV_BIND) --files $(PX_COV_F) \
	$(foreach r,$(PX_COV_RUNS),--data $(PX_COV_DIR)/data/$(subst :,_,$(r)).dat) \
	| tee $(PX_COV_DIR)/report.txt; status=$${PIPESTATUS[0]}; \
	pass=0; known=0; new=0; \
	for r in $(PX_COV_RUNS); do \
		f=$(PX_COV_DIR)/run/$$(echo $$r | tr ":" "_").result; \
		test -f $$f || continue; set -- $$(cat $$f); \
		t=$${2\#*:}; \
		listed=$$(case $$2 in top:*) awk -F'\t' -v a="$$t" -v b="$$t@$(PX_COV_SEED)" \
			'NR > 1 && ($$1 == a || $$1 == b) { print "yes"; exit }' $(PX_KNOWN_FAILURES);; esac); \
		if [ $$1 = PASS ]; then pass=$$((pass + 1)); \
		elif [ -n "$$listed" ]; then known=$$((known + 1)); echo "known failure: $$2"; \
		else new=$$((new + 1)); echo "failed: $$2"; fi; \
	done; \
	missing=$$(( $(words $(PX_COV_RUNS)) - pass - known - new )); \
	echo "$$pass passed, $$known known failures, $$new failed, $$missing without result"; \
	test $$status -eq 0 && test $$new -eq 0 && test $$missing -eq 0

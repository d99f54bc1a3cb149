# Fault injection on sl_px_top: single flips against an unflipped run of the same stimulus.
PX_FI_BUILD := $(BUILD)/px-fi
PX_FI_SEED ?= 1
PX_FI_JOBS ?= 4
PX_FI_BUILD_JOBS ?= 2
PX_FI_CI_FLIPS ?= 1000
PX_FI_FULL_FLIPS ?= 10000
PX_FI_STIMULI := reference heavy
PX_FI_ARGS ?=
# The top-level test source is compiled into the campaign driver, and the
# rest of the top-level testbench is linked as it is.
PX_FI_SOURCES := $(abspath dv/px/fi/sl_px_fi.cpp) $(filter-out %/sl_px_tests.cpp,$(PX_TOP_SOURCES))
PX_FI_CFLAGS := -std=c++20 -O2 -I$(abspath dv/px/fi) -I$(abspath dv/px/top) -I$(abspath dv/px/model)
VL_PX_FI_COMMON := --no-assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

.PHONY: px-fi-build px-fi-ci px-fi-full

# The file list is rtl/px/sl_px.f with every file under rtl/px that it does
# not list appended, and the build says which were added. It is rewritten
# only when it changes, so that Verilator can skip an unchanged model.
# The model takes the prefix Vsl_px_dut, and dv/px/fi/Vsl_px_top.h stands in
# for Vsl_px_top in the harness, so that the recorder sees every eval.
px-fi-build:
	@mkdir -p $(PX_FI_BUILD)
	@added=$$(for f in $$(find rtl/px -name '*.sv' | sort); do grep -qxF "$$f" $(PX_F) || echo $$f; done); \
		{ cat $(PX_F); for f in $$added; do echo $$f; done; } > $(PX_FI_BUILD)/sl_px.f.new; \
		cmp -s $(PX_FI_BUILD)/sl_px.f.new $(PX_FI_BUILD)/sl_px.f || mv $(PX_FI_BUILD)/sl_px.f.new $(PX_FI_BUILD)/sl_px.f; \
		if [ -n "$$added" ]; then echo "px-fi: not in $(PX_F), added to $(PX_FI_BUILD)/sl_px.f:" $$added; fi
	$(VERILATOR) --json-only $(VL_PX_FI_COMMON) -f $(PX_FI_BUILD)/sl_px.f -f $(PX_SIM_F) --top-module sl_px_top \
		-Mdir $(PX_FI_BUILD)/json > $(PX_FI_BUILD)/json.log 2>&1 || { tail -20 $(PX_FI_BUILD)/json.log; exit 1; }
	$(VERILATOR) --json-only $(VL_PX_FI_COMMON) -DSYNTHESIS -f $(PX_FI_BUILD)/sl_px.f -f $(PX_SIM_F) \
		--top-module sl_px_top -Mdir $(PX_FI_BUILD)/json_synth > $(PX_FI_BUILD)/json.log 2>&1 \
		|| { tail -20 $(PX_FI_BUILD)/json.log; exit 1; }
	python3 dv/fi/flops.py $(PX_FI_BUILD)/json/Vsl_px_top.tree.json $(PX_FI_BUILD)/json_synth/Vsl_px_top.tree.json \
		$(PX_FI_BUILD)/flops.txt
	$(VERILATOR) --cc --exe -O2 $(VL_PX_FI_COMMON) --public-flat-rw --savable --prefix Vsl_px_dut \
		-f $(PX_FI_BUILD)/sl_px.f -f $(PX_SIM_F) --top-module sl_px_top -CFLAGS "$(PX_FI_CFLAGS)" \
		$(PX_FI_SOURCES) -Mdir $(PX_FI_BUILD)/obj -o sl_px_fi > $(PX_FI_BUILD)/build.log 2>&1 \
		|| { tail -40 $(PX_FI_BUILD)/build.log; exit 1; }
	$(MAKE) -C $(PX_FI_BUILD)/obj -f Vsl_px_dut.mk -j $(PX_FI_BUILD_JOBS) sl_px_fi >> $(PX_FI_BUILD)/build.log 2>&1 \
		|| { tail -40 $(PX_FI_BUILD)/build.log; exit 1; }

# One process per stimulus makes the unflipped run and forks PX_FI_JOBS
# workers that share its checkpoints. A crash, a time-out or a missing
# worker result fails the summary.
define px_fi_stimulus
	@rm -f $(PX_FI_BUILD)/$(1)_$(2).log
	timeout $(4) $(PX_FI_BUILD)/obj/sl_px_fi --stimulus $(2) --flops $(PX_FI_BUILD)/flops.txt --seed $(PX_FI_SEED) \
		--flips $(3) --jobs $(PX_FI_JOBS) $(PX_FI_ARGS) +verilator+rand+reset+2 +verilator+seed+$(PX_FI_SEED) \
		> $(PX_FI_BUILD)/$(1)_$(2).log 2>&1; echo "exit $$?" >> $(PX_FI_BUILD)/$(1)_$(2).log

endef

define px_fi_run
	$(foreach s,$(PX_FI_STIMULI),$(call px_fi_stimulus,$(1),$(s),$(2),$(3)))
	@python3 dv/px/fi/summary.py --target px-$(1) --jobs $(PX_FI_JOBS) --known $(PX_KNOWN_FAILURES) \
		$(foreach s,$(PX_FI_STIMULI),$(s):$(2):$(PX_FI_BUILD)/$(1)_$(s).log) > $(PX_FI_BUILD)/$(1).txt; \
		status=$$?; cat $(PX_FI_BUILD)/$(1).txt; exit $$status
endef

px-fi-ci: px-fi-build
	$(call px_fi_run,fi-ci,$(PX_FI_CI_FLIPS),240)

px-fi-full: px-fi-build
	$(call px_fi_run,fi-full,$(PX_FI_FULL_FLIPS),3600)

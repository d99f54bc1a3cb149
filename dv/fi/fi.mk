# Fault-injection campaign on sl_top: single flop flips against an unflipped run.
BUILD ?= build
VERILATOR ?= verilator
SHELL := /bin/bash

FI_BUILD := $(BUILD)/fi
FI_SEED ?= 1
FI_JOBS ?= 4
FI_BUILD_JOBS ?= 2
FI_CI_FLIPS ?= 4000
FI_FULL_FLIPS ?= 20000
FI_CI_AIMED ?= 600
FI_FULL_AIMED ?= 3000
FI_RESET_FLIPS ?= 1000
FI_RESTART_FLIPS ?= 1000
FI_ARGS ?=
FI_SOURCES := $(abspath dv/fi/sl_fi.cpp dv/top/sl_harness.cpp dv/model/sl_model.cpp)
FI_SIM_F := $(if $(shell grep -s macros/sim.f rtl/sl.f),,-f rtl/macros/sim.f)
VL_FI_COMMON := --no-assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
VL_FI_FLAGS := --cc --exe -O2 $(VL_FI_COMMON) --public-flat-rw --savable

.PHONY: fi-build fi-ci fi-full fi-reset

# The flop list comes from the elaborated tree, so it follows the RTL.
# Verilator 5.052 makes the save and restore code of the stateless sl_types
# class object store the context pointer, which that object does not have.
# The sed removes those two lines, so the model builds with --savable.
fi-build:
	@mkdir -p $(FI_BUILD)
	$(VERILATOR) --json-only $(VL_FI_COMMON) -f rtl/sl.f $(FI_SIM_F) --top-module sl_top \
		-Mdir $(FI_BUILD)/json > $(FI_BUILD)/json.log 2>&1 || { tail -20 $(FI_BUILD)/json.log; exit 1; }
	$(VERILATOR) --json-only $(VL_FI_COMMON) -DSYNTHESIS -f rtl/sl.f $(FI_SIM_F) --top-module sl_top \
		-Mdir $(FI_BUILD)/json_synth > $(FI_BUILD)/json.log 2>&1 || { tail -20 $(FI_BUILD)/json.log; exit 1; }
	python3 dv/fi/flops.py $(FI_BUILD)/json/Vsl_top.tree.json $(FI_BUILD)/json_synth/Vsl_top.tree.json \
		$(FI_BUILD)/flops.txt
	$(VERILATOR) $(VL_FI_FLAGS) -f rtl/sl.f $(FI_SIM_F) --top-module sl_top \
		-CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/top)" \
		$(FI_SOURCES) -Mdir $(FI_BUILD)/obj -o sl_fi > $(FI_BUILD)/build.log 2>&1 \
		|| { tail -40 $(FI_BUILD)/build.log; exit 1; }
	sed -i '/__Cz[0-9]*::__V\(de\)\?serialize/,/^}/{/vlSymsp->_vm_contextp__/d}' $(FI_BUILD)/obj/*__Slow.cpp
	$(MAKE) -C $(FI_BUILD)/obj -f Vsl_top.mk -j $(FI_BUILD_JOBS) sl_fi >> $(FI_BUILD)/build.log 2>&1 \
		|| { tail -40 $(FI_BUILD)/build.log; exit 1; }

# One process per stimulus makes the unflipped run and forks FI_JOBS workers
# that share its checkpoints. The uniform flips and the aimed flips (after
# the uniform ones, round the aimed groups) are each split evenly between
# the idle and the commit stimulus. A crash, a time-out or a missing worker
# result fails the run.
define fi_stimulus
	@rm -f $(FI_BUILD)/$(1)_$(2).log
	timeout $(4) $(FI_BUILD)/obj/sl_fi --stimulus $(2) --flops $(FI_BUILD)/flops.txt --seed $(FI_SEED) \
		--flips $(3) --aimed $(or $(5),0) --jobs $(FI_JOBS) $(FI_ARGS) +verilator+rand+reset+2 \
		+verilator+seed+$(FI_SEED) > $(FI_BUILD)/$(1)_$(2).log 2>&1; echo "exit $$?" >> $(FI_BUILD)/$(1)_$(2).log
endef

# $(1) run name, $(2) uniform flips, $(3) aimed flips, $(4) time-out per stimulus
define fi_run
	$(call fi_stimulus,$(1),idle,$(shell expr $(2) / 2),$(4),$(shell expr $(3) / 2))
	$(call fi_stimulus,$(1),commit,$(shell expr $(2) - $(2) / 2),$(4),$(shell expr $(3) - $(3) / 2))
	@python3 dv/fi/summary.py $(FI_JOBS) \
		idle:$(shell expr $(2) / 2 + $(3) / 2):$(FI_BUILD)/$(1)_idle.log \
		commit:$(shell expr $(2) - $(2) / 2 + $(3) - $(3) / 2):$(FI_BUILD)/$(1)_commit.log \
		> $(FI_BUILD)/$(1).txt; status=$$?; cat $(FI_BUILD)/$(1).txt; exit $$status
endef

# Flips aimed at the six reset-synchronizer flops, from four crossings
# before the first slot (rst_n still low) to the end of the setup. The first
# 528 flips cover every bit in every cycle of the first eight crossings. The
# restart stimulus does the same around a release in mid-run. There rst_n
# falls eleven times while frames flow, once in every cycle of the slot, and
# half of the later flips go next to a fall.
define fi_reset_run
	$(call fi_stimulus,reset,reset,$(FI_RESET_FLIPS),600)
	$(call fi_stimulus,reset,restart,$(FI_RESTART_FLIPS),600)
	@python3 dv/fi/summary.py $(FI_JOBS) reset:$(FI_RESET_FLIPS):$(FI_BUILD)/reset_reset.log \
		restart:$(FI_RESTART_FLIPS):$(FI_BUILD)/reset_restart.log \
		> $(FI_BUILD)/reset.txt; status=$$?; cat $(FI_BUILD)/reset.txt; exit $$status
endef

fi-ci: fi-build
	$(call fi_run,ci,$(FI_CI_FLIPS),$(FI_CI_AIMED),600)
	$(call fi_reset_run)

fi-reset: fi-build
	$(call fi_reset_run)

fi-full: fi-build
	$(call fi_run,full,$(FI_FULL_FLIPS),$(FI_FULL_AIMED),3600)

# Gate-level simulation of the synthesized netlist.
GL_BUILD := $(BUILD)/gl
GL_OBJ := $(GL_BUILD)/obj
GL_NETLIST ?= $(SYN_DIR)/results/asap7/shoreline/base/1_2_yosys.v
GL_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(sort $(wildcard $(GL_CELL_DIR)/*RVT*.v)) $(GL_CELL_DIR)/empty.v
GL_VL_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(GL_CELLS)) dv/gl/sl_gl_cells.v
GL_MACROS := $(shell cat rtl/macros/sim.f)
GL_TEST ?= smoke
GL_SEED ?= 1
GL_FLIPS ?= 300

# Verilator and GCC settings for a flat netlist of about 300,000 cells
GL_SPLIT ?= 20000
GL_SPLIT_FUNCS ?= 2000
GL_OPT_FAST ?= -O0
GL_OPT_SLOW ?= -O0
VL_GL_FLAGS := --cc --exe -j $(JOBS) --x-assign unique --x-initial unique --timescale 1ns/1ps \
	--output-split $(GL_SPLIT) --output-split-cfuncs $(GL_SPLIT_FUNCS) \
	-Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN
VL_GL_CFLAGS := -std=c++17 -I$(abspath dv/model) -I$(abspath dv/top)
GL_MAKE_OPT := OPT_FAST=$(GL_OPT_FAST) OPT_SLOW=$(GL_OPT_SLOW) OPT_GLOBAL=$(GL_OPT_FAST)

.PHONY: gl-netlist gl-build gl-top gl-xstart gl-upset

gl-netlist:
	@test -f $(GL_NETLIST) || { echo "no netlist at $(GL_NETLIST), run make synth"; exit 1; }
	@test -n "$(wildcard $(GL_CELL_DIR)/*RVT*.v)" || { echo "no ASAP7 cell models in $(GL_CELL_DIR)"; exit 1; }

# VERILATOR MODEL
# Copy flops of the triplicated registers get a cell variant with public
# state, found by the instance names that synthesis keeps.
$(GL_OBJ)/Vsl_top.mk: $(GL_NETLIST) dv/gl/sl_gl_cells.v dv/gl/sl_gl.vlt | gl-netlist
	@rm -rf $(GL_OBJ); mkdir -p $(GL_OBJ)
	@awk '$$1 ~ /^DFF.*_ASAP7_75t_R$$/ && $$2 ~ /\.g_copy\[[012]\]\.copy_q/ { sub($$1, $$1 "_copy"); n++ } \
		{ print } END { print n + 0 > "/dev/stderr" }' $(GL_NETLIST) > $(GL_BUILD)/netlist.v 2> $(GL_BUILD)/copies.txt
	@echo "gl-build: $$(cat $(GL_BUILD)/copies.txt) copy flops made public"
	@test $$(cat $(GL_BUILD)/copies.txt) -gt 0
	@start=$$(date +%s); \
	$(VERILATOR) $(VL_GL_FLAGS) dv/gl/sl_gl.vlt $(GL_BUILD)/netlist.v $(GL_VL_CELLS) $(GL_MACROS) \
		--top-module sl_top -CFLAGS "$(VL_GL_CFLAGS)" $(TOP_SOURCES) -Mdir $(GL_OBJ) -o sl_top_test \
		> $(GL_BUILD)/verilate.log 2>&1 || { tail -40 $(GL_BUILD)/verilate.log; exit 1; }; \
	echo "gl-build: verilated in $$(( $$(date +%s) - start )) s"

# The upset driver links against the same model as the harness test.
gl-build: $(GL_OBJ)/Vsl_top.mk
	@start=$$(date +%s); \
	$(MAKE) -C $(GL_OBJ) -f Vsl_top.mk -j $(JOBS) $(GL_MAKE_OPT) sl_top_test > $(GL_BUILD)/compile.log 2>&1 \
		&& $(MAKE) -C $(GL_OBJ) -f $(abspath dv/gl/upset.mk) -j $(JOBS) $(GL_MAKE_OPT) GL_DIR=$(abspath dv/gl) \
		sl_gl_upset >> $(GL_BUILD)/compile.log 2>&1 || { tail -40 $(GL_BUILD)/compile.log; exit 1; }; \
	echo "gl-build: C++ compiled in $$(( $$(date +%s) - start )) s"

# HARNESS TEST
# From random initial state
gl-top: gl-build
	@start=$$(date +%s); \
	$(GL_OBJ)/sl_top_test $(GL_TEST) $(GL_SEED) +verilator+rand+reset+2 +verilator+seed+$(GL_SEED) \
		> $(GL_BUILD)/top_$(GL_TEST).log 2>&1; \
	tail -n 25 $(GL_BUILD)/top_$(GL_TEST).log; \
	echo "gl-top: $(GL_TEST) ran in $$(( $$(date +%s) - start )) s"; \
	grep -qx "PASS $(GL_TEST)" $(GL_BUILD)/top_$(GL_TEST).log

# START FROM X
# Icarus keeps the platform models, whose UDPs carry X.
gl-xstart: gl-netlist
	@mkdir -p $(GL_BUILD)
	@start=$$(date +%s); \
	iverilog -g2012 -s tb_sl_gl_xstart -o $(GL_BUILD)/xstart.vvp dv/gl/tb_sl_gl_xstart.sv $(GL_NETLIST) $(GL_CELLS) $(GL_MACROS) \
		> $(GL_BUILD)/xstart_build.log 2>&1 \
		|| { grep -v "sorry: ifnone" $(GL_BUILD)/xstart_build.log | tail -40; exit 1; }; \
	echo "gl-xstart: Icarus compiled in $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); \
	vvp -n $(GL_BUILD)/xstart.vvp > $(GL_BUILD)/xstart.log 2>&1; \
	cat $(GL_BUILD)/xstart.log; \
	echo "gl-xstart: ran in $$(( $$(date +%s) - start )) s"; \
	grep -qx "tb_sl_gl_xstart: PASS" $(GL_BUILD)/xstart.log

# UPSETS
# Single flips into copies of the triplicated registers
gl-upset: gl-build
	@start=$$(date +%s); \
	$(GL_OBJ)/sl_gl_upset --flips $(GL_FLIPS) --seed $(GL_SEED) +verilator+rand+reset+2 \
		+verilator+seed+$(GL_SEED) > $(GL_BUILD)/upset.log 2>&1; \
	grep -v "^FLIP " $(GL_BUILD)/upset.log | tail -n 80; \
	echo "gl-upset: ran in $$(( $$(date +%s) - start )) s"; \
	grep -qx "PASS gl_upset" $(GL_BUILD)/upset.log

# Gate-level simulation of the synthesized Shoreline-PX netlist, with the cell
# models and Verilator settings of dv/gl/gl.mk.
PX_GL_BUILD := $(BUILD)/px/gl
PX_GL_OBJ := $(PX_GL_BUILD)/obj
PX_GL_NETLIST ?= $(PX_SYN_DIR)/results/asap7/shoreline_px/base/1_2_yosys.v
PX_GL_MACROS := $(shell cat $(PX_SIM_F))
PX_GL_TEST ?= smoke
PX_GL_SEED ?= 1
VL_PX_GL_CFLAGS := -std=c++20 -I$(abspath dv/px/model) -I$(abspath dv/px/top)

.PHONY: px-gl-netlist px-gl-build px-gl-top px-gl-xstart

px-gl-netlist:
	@test -f $(PX_GL_NETLIST) || { echo "no netlist at $(PX_GL_NETLIST), run make px-synth"; exit 1; }
	@test -n "$(wildcard $(GL_CELL_DIR)/*RVT*.v)" || { echo "no ASAP7 cell models in $(GL_CELL_DIR)"; exit 1; }

# HARNESS TEST
# The top-level harness and scoreboard of dv/px/top, with the netlist in place
# of the RTL, from random initial state.
$(PX_GL_OBJ)/Vsl_px_top.mk: $(PX_GL_NETLIST) | px-gl-netlist
	@rm -rf $(PX_GL_OBJ); mkdir -p $(PX_GL_OBJ)
	@start=$$(date +%s); \
	$(VERILATOR) $(VL_GL_FLAGS) $(PX_GL_NETLIST) $(GL_VL_CELLS) $(PX_GL_MACROS) --top-module sl_px_top \
		-CFLAGS "$(VL_PX_GL_CFLAGS)" $(PX_TOP_SOURCES) -Mdir $(PX_GL_OBJ) -o sl_px_top_test \
		> $(PX_GL_BUILD)/verilate.log 2>&1 || { tail -40 $(PX_GL_BUILD)/verilate.log; exit 1; }; \
	echo "px-gl-build: verilated in $$(( $$(date +%s) - start )) s"

px-gl-build: $(PX_GL_OBJ)/Vsl_px_top.mk
	@start=$$(date +%s); \
	$(MAKE) -C $(PX_GL_OBJ) -f Vsl_px_top.mk -j $(JOBS) $(GL_MAKE_OPT) sl_px_top_test > $(PX_GL_BUILD)/compile.log 2>&1 \
		|| { tail -40 $(PX_GL_BUILD)/compile.log; exit 1; }; \
	echo "px-gl-build: C++ compiled in $$(( $$(date +%s) - start )) s"

px-gl-top: px-gl-build
	@start=$$(date +%s); \
	$(PX_GL_OBJ)/sl_px_top_test $(PX_GL_TEST) $(PX_GL_SEED) +verilator+rand+reset+2 +verilator+seed+$(PX_GL_SEED) \
		> $(PX_GL_BUILD)/top_$(PX_GL_TEST).log 2>&1; \
	tail -n 25 $(PX_GL_BUILD)/top_$(PX_GL_TEST).log; \
	echo "px-gl-top: $(PX_GL_TEST) ran in $$(( $$(date +%s) - start )) s"; \
	grep -qx "PASS $(PX_GL_TEST)" $(PX_GL_BUILD)/top_$(PX_GL_TEST).log

# START FROM X
# Icarus keeps the platform models, whose UDPs carry X.
px-gl-xstart: px-gl-netlist
	@mkdir -p $(PX_GL_BUILD)
	@start=$$(date +%s); \
	iverilog -g2012 -s tb_sl_px_gl_xstart -o $(PX_GL_BUILD)/xstart.vvp dv/px/gl/tb_sl_px_gl_xstart.sv $(PX_GL_NETLIST) \
		$(GL_CELLS) $(PX_GL_MACROS) > $(PX_GL_BUILD)/xstart_build.log 2>&1 \
		|| { grep -v "sorry: ifnone" $(PX_GL_BUILD)/xstart_build.log | tail -40; exit 1; }; \
	echo "px-gl-xstart: Icarus compiled in $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); \
	vvp -n $(PX_GL_BUILD)/xstart.vvp > $(PX_GL_BUILD)/xstart.log 2>&1; \
	cat $(PX_GL_BUILD)/xstart.log; \
	echo "px-gl-xstart: ran in $$(( $$(date +%s) - start )) s"; \
	grep -qx "tb_sl_px_gl_xstart: PASS" $(PX_GL_BUILD)/xstart.log

# Gate-level simulation of the synthesized netlist.
GL_BUILD := $(BUILD)/gl
GL_NETLIST ?= $(SYN_DIR)/results/asap7/shoreline/base/1_2_yosys.v
GL_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(sort $(wildcard $(GL_CELL_DIR)/*RVT*.v)) $(GL_CELL_DIR)/empty.v
GL_MACROS := $(shell cat rtl/macros/sim.f)
GL_TEST ?= smoke
GL_SEED ?= 1
GL_FLIPS ?= 300
GL_SOURCES := $(abspath dv/top/sl_top_test.cpp dv/top/sl_harness.cpp dv/model/sl_model.cpp)
VL_GL_FLAGS := --cc --exe --build -j $(JOBS) --x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN
VL_GL_CFLAGS := -std=c++17 -O2

.PHONY: gl-netlist gl-build gl-top gl-xstart gl-upset

gl-netlist:
	@test -f $(GL_NETLIST) || { echo "no netlist at $(GL_NETLIST), run make synth"; exit 1; }
	@test -n "$(wildcard $(GL_CELL_DIR)/*RVT*.v)" || { echo "no ASAP7 cell models in $(GL_CELL_DIR)"; exit 1; }

# One Verilator model serves the harness test and the upset driver. The
# state of every flop cell is public so that the driver can flip it.
gl-build: gl-netlist
	@mkdir -p $(GL_BUILD)
	@start=$$(date +%s); \
	$(VERILATOR) $(VL_GL_FLAGS) dv/gl/sl_gl.vlt $(GL_NETLIST) $(GL_CELLS) $(GL_MACROS) --top-module sl_top \
		-CFLAGS "$(VL_GL_CFLAGS) -I$(abspath dv/model) -I$(abspath dv/top)" \
		$(GL_SOURCES) -Mdir $(GL_BUILD)/obj -o sl_top_test > $(GL_BUILD)/build.log 2>&1 \
		|| { tail -40 $(GL_BUILD)/build.log; exit 1; }; \
	$(MAKE) -C $(GL_BUILD)/obj -f $(abspath dv/gl/upset.mk) GL_DIR=$(abspath dv/gl) sl_gl_upset \
		>> $(GL_BUILD)/build.log 2>&1 || { tail -40 $(GL_BUILD)/build.log; exit 1; }; \
	echo "gl-build: Verilator model built in $$(( $$(date +%s) - start )) s"

# Harness test on the netlist, from random initial state
gl-top: gl-build
	@start=$$(date +%s); \
	$(GL_BUILD)/obj/sl_top_test $(GL_TEST) $(GL_SEED) +verilator+rand+reset+2 +verilator+seed+$(GL_SEED) \
		> $(GL_BUILD)/top_$(GL_TEST).log 2>&1; \
	tail -n 25 $(GL_BUILD)/top_$(GL_TEST).log; \
	echo "gl-top: $(GL_TEST) ran in $$(( $$(date +%s) - start )) s"; \
	grep -qx "PASS $(GL_TEST)" $(GL_BUILD)/top_$(GL_TEST).log

# Start from unknown state in Icarus
gl-xstart: gl-netlist
	@mkdir -p $(GL_BUILD)
	@start=$$(date +%s); \
	iverilog -g2012 -s tb_sl_gl_xstart -o $(GL_BUILD)/xstart.vvp dv/gl/tb_sl_gl_xstart.sv $(GL_NETLIST) \
		$(GL_CELLS) $(GL_MACROS) > $(GL_BUILD)/xstart_build.log 2>&1 \
		|| { grep -v "sorry: ifnone" $(GL_BUILD)/xstart_build.log | tail -40; exit 1; }; \
	echo "gl-xstart: Icarus compiled in $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); \
	vvp -n $(GL_BUILD)/xstart.vvp > $(GL_BUILD)/xstart.log 2>&1; \
	cat $(GL_BUILD)/xstart.log; \
	echo "gl-xstart: ran in $$(( $$(date +%s) - start )) s"; \
	grep -qx "tb_sl_gl_xstart: PASS" $(GL_BUILD)/xstart.log

# Single flips into copies of the triplicated registers
gl-upset: gl-build
	@start=$$(date +%s); \
	$(GL_BUILD)/obj/sl_gl_upset --flips $(GL_FLIPS) --seed $(GL_SEED) +verilator+rand+reset+2 \
		+verilator+seed+$(GL_SEED) > $(GL_BUILD)/upset.log 2>&1; \
	grep -v "^FLIP " $(GL_BUILD)/upset.log | tail -n 80; \
	echo "gl-upset: ran in $$(( $$(date +%s) - start )) s"; \
	grep -qx "PASS gl_upset" $(GL_BUILD)/upset.log

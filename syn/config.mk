export PLATFORM = asap7
export DESIGN_NAME = sl_top
export DESIGN_NICKNAME = shoreline

export VERILOG_FILES = $(addprefix $(SL_ROOT)/,$(shell $(SL_ROOT)/syn/flist.sh $(SL_ROOT)/rtl/sl.f))
export SDC_FILE = $(SL_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(SL_ROOT)/syn/keep.tcl
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef $(PLATFORM_DIR)/lef/fakeram_512x8.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram_512x8.lib

export CORNER = WC

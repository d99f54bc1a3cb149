export PLATFORM = asap7
export DESIGN_NAME = sl_px_top
export DESIGN_NICKNAME = shoreline_px

export VERILOG_FILES = $(addprefix $(SL_ROOT)/,$(shell $(SL_ROOT)/syn/flist.sh $(SL_ROOT)/rtl/px/sl_px.f))
export SDC_FILE = $(SL_ROOT)/syn/px/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(SL_ROOT)/syn/keep.tcl
export ADDER_MAP_FILE :=

PX_MACROS = fakeram7_256x32 fakeram_256x128 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach m,$(PX_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC

UNIT ?= sl_px_timing
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES = $(addprefix $(SL_ROOT)/,$(shell $(SL_ROOT)/syn/flist.sh $(SL_ROOT)/rtl/px/sl_px.f))
export SDC_FILE = $(SL_ROOT)/syn/px/unit.sdc

# MEMORY MACROS
# The hit memory, the BX table and the trigger queue each map to their own
# fakeram macros. The platform grid adds the macro straps on M4 and M5.
PX_MACROS = fakeram7_256x32 fakeram_256x128 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach m,$(PX_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

include $(SL_ROOT)/syn/pnr/layout.mk

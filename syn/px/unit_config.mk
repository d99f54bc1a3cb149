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

# REDUCED SIZE
# sl_px_hit_in is past 40,000 cells and is laid out with 4 of its 8 lanes. Its
# ports keep the package widths, and the count outputs of lanes 4 to 7 are
# left undriven. The FLOW_VARIANT full runs keep it at its real size.
PX_CFG_TAIL = mem_words:512,ts_w:9,count_slots:32,in_fifo_depth:8,queue_depth:32,skip_runs:4,out_fifo_depth:16,num_out_links:4,slot_cycles:8
ifneq ($(FLOW_VARIANT),full)
ifeq ($(UNIT),sl_px_hit_in)
export VERILOG_TOP_PARAMS = CFG '{num_groups:4,$(PX_CFG_TAIL)}
endif
endif

# FLOORPLAN OF sl_px_hit_mem
# The macro placer put four macros up to 84 um apart on one clock leaf, and
# hold repair of the port-to-macro paths then stopped at the resizer's cap
# (RSZ-0060). Each group's two banks face each other across one pin channel
# instead, with every macro clock pin on the middle channel.
ifeq ($(UNIT),sl_px_hit_mem)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 116 116
export CORE_AREA = 1.026 1.08 114.966 114.75
export MACRO_PLACEMENT_TCL = $(SL_ROOT)/syn/px/sl_px_hit_mem_macros.tcl
endif

# FLOORPLAN OF sl_px_bx_table
# The two macros are taller with their halos than the core that 45%
# utilization gives (MPL-0006), so the core is 74 x 98 um with one macro at
# each side. They stay upright, because only the vertical M5 straps reach
# their M4 supply rails.
ifeq ($(UNIT),sl_px_bx_table)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 76 100
export CORE_AREA = 1.026 1.08 74.97 98.82
export MACRO_PLACEMENT_TCL = $(SL_ROOT)/syn/px/sl_px_bx_table_macros.tcl
endif

include $(SL_ROOT)/syn/pnr/layout.mk

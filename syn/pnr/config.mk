UNIT ?= sl_timing
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES = $(addprefix $(SL_ROOT)/,$(shell $(SL_ROOT)/syn/flist.sh $(SL_ROOT)/rtl/sl.f))
export SDC_FILE = $(SL_ROOT)/syn/pnr/unit.sdc

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef $(PLATFORM_DIR)/lef/fakeram_512x8.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram_512x8.lib

# REDUCED SIZES
# Units past 40,000 cells are laid out at a smaller configuration of the same
# RTL. The FLOW_VARIANT full runs keep every unit at its real size.
SL_CFG_BASE = chan_per_link:4,num_out_links:6,slot_cycles:11,seq_w:8,bx_w:12,orbit_w:24,hist_depth:16,stamp_w:4
SL_CFG_MAC = num_tiles:3,num_filters:8,num_latent:16,num_lanes:224,ring_depth:11,conv_cycles:4,dense_width:14,lanes_per_word:10,wgroups:23
SL_CFG_MAC_SMALL = num_tiles:1,num_filters:4,num_latent:8,num_lanes:36,ring_depth:11,conv_cycles:4,dense_width:3,lanes_per_word:10,wgroups:4
SL_CFG_TAIL = bank_words:253,sram_words:512,reload_window:25,min_orbit:64,pipe_depth:5,warmup:32
ifneq ($(FLOW_VARIANT),full)
ifeq ($(UNIT),sl_link_align)
export VERILOG_TOP_PARAMS = CFG '{num_links:4,$(SL_CFG_BASE),$(SL_CFG_MAC),$(SL_CFG_TAIL)}
endif
ifeq ($(UNIT),sl_mac_array)
export VERILOG_TOP_PARAMS = CFG '{num_links:12,$(SL_CFG_BASE),$(SL_CFG_MAC_SMALL),$(SL_CFG_TAIL)}
endif
endif

# MACRO PLACEMENT
# The automatic placer can put the small check-bit macro at the right edge,
# where its power grid finds no straps (PDN-0233), so the store's three
# macros sit in one row from the left.
ifeq ($(UNIT),sl_weight_store)
export MACRO_PLACEMENT_TCL = $(SL_ROOT)/syn/pnr/sl_weight_store_macros.tcl
endif

include $(SL_ROOT)/syn/pnr/layout.mk

export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# TIMING CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# HOLD REPAIR
# Hold is repaired with 20 ps to spare, because the slack still moves by
# several ps in detailed routing, after the last repair.
export HOLD_SLACK_MARGIN = 20

# FLOORPLAN
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY_LB_ADDON ?= 0.10

# PLACEMENT EFFORT
# Global placement runs without timing-driven passes to shorten the layout of
# the larger units. Every unit has several hundred ps of setup slack after
# synthesis, and timing is still repaired after placement, CTS and global
# routing.
export GPL_TIMING_DRIVEN = 0

export POST_FINAL_REPORT_TCL = $(SL_ROOT)/syn/pnr/signoff.tcl

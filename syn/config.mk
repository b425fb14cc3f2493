KD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# DESIGN
export PLATFORM     = asap7
export DESIGN_NAME ?= kd_top_poll

# Both builds' lists are read, because the framed top, kd_frame and kd_map are only in the framed list.
export VERILOG_FILES        = $(addprefix $(KD_ROOT)/,$(sort $(filter %.v %.sv,$(shell cat $(KD_ROOT)/rtl/kd_poll.f $(KD_ROOT)/rtl/kd_frame.f))))
export VERILOG_INCLUDE_DIRS = $(KD_ROOT)/rtl
export VERILOG_DEFINES      = -DKD_ASAP7
export SDC_FILE             = $(KD_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# kd_gq keeps its 32-entry sorted queue in flops (7,360 bits) because every entry is compared
# in parallel. The limit sits just above it to catch any array that misses the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 7680

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Every tile that kd_ram_sp and kd_ram_1r1w can pick is listed, because the tile shape follows
# the top parameters.
KD_MACROS = fakeram7_2048x39 \
            fakeram7_256x256 \
            fakeram7_256x32 \
            fakeram7_128x64 \
            fakeram7_64x256 \
            fakeregfile_128x64 \
            fakeregfile_64x64 \
            fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(KD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(KD_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# REPORTS
# The flow's own stage reports are skipped, because syn/report.tcl times the routed design at
# both corners.
export SKIP_REPORT_METRICS = 1

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55

# PINS
# Pins keep four tracks apart, and a unit with more pins than its core edge can hold at that
# spacing gets a larger core (syn/pre_floorplan.tcl). M7 takes vertical pins beside M5 so that
# such a core is about half the area. M6 is left out because its power stripes end in pins at
# the core edge, and the pin placer does not avoid them.
export KD_PIN_SPACING    = 4
export KD_PIN_LAYERS_HOR = M4
export KD_PIN_LAYERS_VER = M5 M7
export IO_PLACER_H       = $(KD_PIN_LAYERS_HOR)
export IO_PLACER_V       = $(KD_PIN_LAYERS_VER)
export PLACE_PINS_ARGS   = -min_distance $(KD_PIN_SPACING) -min_distance_in_tracks

# The reset net has no buffer tree until placement, so floorplan repair leaves its paths out.
export PRE_FLOORPLAN_TCL  = $(KD_ROOT)/syn/pre_floorplan.tcl
export POST_FLOORPLAN_TCL = $(KD_ROOT)/syn/reset_timed.tcl

# HOLD MARGIN
# Hold is repaired 25 ps past zero. Repair at zero left kd_map's register file address pins
# up to 12 ps short at BC once the routed parasitics were read, because the macro clock pin
# lands 45 ps after the launching flops.
export HOLD_SLACK_MARGIN ?= 25

# M2 CAPACITY
# Global routing fills M2 first, and M2 takes most of the detailed-route violations in ASAP7
# (end-of-line keepout against the cell pin stubs). The global router is offered a fifth of
# its tracks instead of the platform's three quarters, so long horizontal runs go to M4 and
# M2 is left to pin access.
export KD_M2_ADJUSTMENT    ?= 0.8
export PRE_GLOBAL_ROUTE_TCL = $(KD_ROOT)/syn/pre_global_route.tcl

TT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DESIGN
export PLATFORM = asap7
TT_TOP ?= tt_event_seq
export DESIGN_NAME = $(TT_TOP)
export DESIGN_NICKNAME = $(TT_TOP)

# The layout starts from the synthesized netlist of one build, which the make target passes in.
TT_NETLIST ?= $(TT_ROOT)/build/synth/unit-$(TT_TOP)/$(TT_TOP).v
export SYNTH_NETLIST_FILES = $(TT_NETLIST)
export VERILOG_FILES = $(TT_NETLIST)
export SDC_FILE = $(TT_ROOT)/syn/constraints.sdc

# MACROS
# Every macro that the RAM wrapper can choose, whether or not this build uses it
TT_MACROS = fakeram7_128x64 fakeram_256x64 fakeram7_256x32 fakeram_256x128 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(TT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
# The macros have no GDS view.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# A unit laid out alone has thousands of ports, so pins take every track to fit the die edge.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION = 45
# The z-channel selector and the exchange receiver have a port for every bit of both configuration
# banks (12,504 and 8,910 pins), too many for the die edge at 45%, so the die is sized for the pins
# instead. At 30% their edges hold 13,732 and 10,844 positions.
ifneq ($(filter $(TT_TOP),tt_zsel_small tt_xchg_in),)
export CORE_UTILIZATION = 30
endif
# The finder at the small build has 10,203 pins, and at 45% its die edge holds 8,132 positions. At
# 28% it holds 10,296.
ifeq ($(TT_TOP),tt_finder_small)
export CORE_UTILIZATION = 28
endif
# The reset synchronizer is two flops, and a die sized by utilization is too narrow for the power
# straps, so it gets a fixed die instead.
ifeq ($(TT_TOP),tt_reset_sync)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 30 30
export CORE_AREA = 3 3 27 27
endif
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

# TIMING REPAIR
# Hold is repaired on estimated wires. Without a margin the first layout of tt_meb ended 36 ps
# short of hold at the fast corner, so repair aims 20 ps above zero, on top of the 20 ps of hold
# uncertainty in the constraints.
export HOLD_SLACK_MARGIN = 20
# The SRAM data pins of tt_meb meet hold narrowly, and routed wires came out 22 ps faster than the
# estimate on them (one layout ended at -2 ps at BC), so repair aims higher there.
ifeq ($(TT_TOP),tt_meb)
export HOLD_SLACK_MARGIN = 30
endif
# The register files of the reduced decision and of the formatter are placed by scripts of their
# own, which keep their pin edges off the positions where the router could not reach the pins
# cleanly.
ifeq ($(TT_TOP),tt_decision_small)
export MACRO_PLACEMENT_TCL = $(TT_ROOT)/syn/units/tt_decision_small_macros.tcl
endif
ifeq ($(TT_TOP),tt_outfmt)
export MACRO_PLACEMENT_TCL = $(TT_ROOT)/syn/units/tt_outfmt_macros.tcl
endif

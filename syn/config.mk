# one configuration for every unit, with FLO_TOP, FLO_NETLIST (the synthesized
# netlist) and FLO_ROOT (the repository) set by make pnr

include $(FLO_ROOT)/syn/asap7.mk

export PLATFORM = asap7
export DESIGN_NAME = $(FLO_TOP)
export DESIGN_NICKNAME = $(FLO_TOP)
export SYNTH_NETLIST_FILES = $(FLO_NETLIST)
export VERILOG_FILES = $(FLO_NETLIST)
export SDC_FILE = $(FLO_ROOT)/syn/flo.sdc

# two corners, macros with their own views
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(FLO_MACRO_LEFS)
export ADDITIONAL_LIBS = $(FLO_MACRO_LIBS)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO ?= 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# The input buffer's RAMs bring all 523 pins out on M4 along one edge, and
# with 2 um halos the channels between them ran out of tracks in global
# routing. Its macros get the platform's 10 um halos and its cells more room.
ifeq ($(FLO_TOP),flo_im_buf)
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.50
endif

# clock pin in the middle of an edge
export PRE_IO_PLACEMENT_TCL = $(FLO_ROOT)/syn/place_clock_pin.tcl

# wide datapath ports outnumber the pin slots at every second track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# reset paths are timed after placement
export PRE_CTS_TCL = $(FLO_ROOT)/syn/time_reset.tcl

# Ports are timed against the unit's own tree once it is built, at each
# corner. Timing repair then waits for global routing, so that hold repair
# does not pad port paths against the virtual clock of the SDC.
export POST_CTS_TCL = $(FLO_ROOT)/syn/port_clock.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# hold repair aims past zero, because routing can take back some 20 ps
export HOLD_SLACK_MARGIN ?= 20

# Design repair aims a fifth inside the slew and load limits, because detailed
# routing adds to the wire that global routing estimated. It runs once more
# after timing repair, whose buffers it would otherwise never see.
export SLEW_MARGIN ?= 20
export CAP_MARGIN ?= 20
export POST_GLOBAL_ROUTE_TCL = $(FLO_ROOT)/syn/repair_after_timing.tcl

# Unit layout settings for ASAP7

export PLATFORM = asap7
export DESIGN_NAME = $(MDC_TOP)
export DESIGN_NICKNAME = $(MDC_UNIT)
export SYNTH_NETLIST_FILES = $(MDC_NETLIST)
export SDC_FILE = $(MDC_PNR_HOME)/mdc_unit.sdc

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
# The scheduler takes the queue's age matrix at its ports (8,857 pins), and at 35 % its pins
# leave the router a short between two neighbours, so its die is made larger.
ifeq ($(MDC_UNIT),sched)
export CORE_UTILIZATION ?= 30
endif
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Hold buffers and figures for the unit table
# Repair hold 10 ps past zero, because routed wires can take back a few picoseconds.
# The sub-channel's detailed routing took back 10.9 ps at a data pin of its mask RAM,
# so its margin is 20 ps.
# The register block passes the APB address to every unit's window on a wire and a buffer, and
# with a 10 ps margin it ended 1.8 ps short of hold at the fast corner on such a feedthrough.
ifneq ($(filter subch regs,$(MDC_UNIT)),)
export HOLD_SLACK_MARGIN ?= 20
endif
export HOLD_SLACK_MARGIN ?= 10
# Repair setup 15 ps past zero, because detailed routing takes back some of the slack that the
# repairs after the clock tree and the global routes leave, and hold repair keeps that margin too.
export SETUP_SLACK_MARGIN ?= 15
export POST_CTS_TCL = $(MDC_PNR_HOME)/hold.tcl
export POST_FINAL_REPORT_TCL = $(MDC_PNR_HOME)/report.tcl

# Pins on every track of two layers each way, because many units are bounded by their ports
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

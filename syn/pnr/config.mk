# Layout of one unit of the default build, chosen by UNIT (see PNR_UNITS).

# UNITS
# Each unit is laid out as its own top with the parameters that the default
# build gives it. Both front-end ports are one module with the same parameters,
# so the port is laid out once.
PNR_UNITS = fe timebase capture peak regs dma replica loop lane fft verify

PNR_TOP_fe         = mls_fe_port
PNR_PARAMS_fe      = SAMPLE_WIDTH=4
PNR_TOP_timebase   = mls_timebase
PNR_PARAMS_timebase = CHANNELS=32
PNR_TOP_capture    = mls_acq_capture
PNR_PARAMS_capture = FFT_POINTS=65536
PNR_TOP_peak       = mls_peak
PNR_PARAMS_peak    = FFT_POINTS=65536 CHANNELS=32
PNR_TOP_regs       = mls_regs
PNR_PARAMS_regs    = FFT_POINTS=65536 CHANNELS=32 SAMPLE_WIDTH=4 CODE_CHIPS=10230 ACC_WIDTH=28
PNR_TOP_dma        = mls_dma
PNR_PARAMS_dma     = CHANNELS=32 CODE_CHIPS=10230
PNR_TOP_replica    = mls_replica
PNR_PARAMS_replica = FFT_POINTS=65536 CHANNELS=32 CODE_CHIPS=10230
PNR_TOP_loop       = mls_loop
PNR_PARAMS_loop    = CHANNELS=32 CODE_CHIPS=10230
PNR_TOP_lane       = mls_lane
PNR_PARAMS_lane    = LANE=0 SLOTS_USED=16 CODE_CHIPS=10230 ACC_WIDTH=28 CODE_READERS=3
PNR_TOP_fft        = mls_fft
PNR_PARAMS_fft     = FFT_POINTS=65536 CHANNELS=32
PNR_TOP_verify     = mls_verify
PNR_PARAMS_verify  = CHANNELS=32 CODE_CHIPS=10230 FFT_POINTS=65536

# Sign-off corners, each timed on its own after the flow (corners.tcl)
PNR_CORNERS = WC BC

# Core utilization in percent, lower where macros take most of the die or
# where the ports need a longer edge
PNR_UTIL_DEFAULT   = 55
PNR_UTIL_fft       = 50
PNR_UTIL_lane      = 45
PNR_UTIL_regs      = 30
PNR_UTIL_dma       = 35
PNR_UTIL_loop      = 35

ifneq ($(UNIT),)

PNR_HOME := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM    = asap7
export DESIGN_NAME = $(PNR_TOP_$(UNIT))
export SDC_FILE    = $(PNR_HOME)/constraint.sdc

# The netlist comes from the unit's own synthesis run.
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)

# MACROS
# Every SRAM and register-file macro that a RAM wrapper can instantiate. A unit
# that uses none of them only reads their views.
PNR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 \
             fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# The steps read the WC libraries alone. Before the clock tree and global route
# steps, scenes.tcl gives every sign-off corner a mode and a scene of its own,
# so that hold is repaired against the port timing of each corner.
export CORNER  = WC
export CORNERS =
export PNR_CORNERS
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export PRE_CTS_TCL          = $(PNR_HOME)/scenes.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_HOME)/scenes.tcl

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = $(or $(PNR_UTIL_$(UNIT)),$(PNR_UTIL_DEFAULT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Units with thousands of ports put a pin on every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired with a small margin at the fast corner. A wide margin does
# not pay: at 80 ps the register block had 27,000 ends to pad, the repair
# stopped at its buffer limit and was taken back.
export HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 0

endif

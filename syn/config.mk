# one unit at a time, named by UNIT, from the synthesized netlist in SYNTH_NETLIST_FILES
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(CONFIG_DIR)hoh_ofdmrx.sdc

# slow corner for the flow's own timing, fast corner for hold
export CORNER = WC
export CORNERS = WC BC

# The RAM wrappers leave each array over 4,096 bits as a fakeram or fakeregfile instance, so
# the macros are read from the netlist. The fake macros have one Liberty view for every corner.
MACROS = $(sort $(shell grep -ohE '\bfake(ram7|regfile)_[0-9]+x[0-9]+\b' $(SYNTH_NETLIST_FILES)))
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(CONFIG_DIR)macro_place.tcl
# room for the pin escapes between a macro's pin edge and the rows
export MACRO_ROWS_HALO_X = 4
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION ?= 40
# The register-file macros have a pin on every second or third M4 track, so the units made
# mostly of them get wider channels in front of their pin edges.
ifneq ($(filter $(UNIT),hoh_chan_est hoh_equalizer hoh_fft),)
export CORE_UTILIZATION = 30
endif
# The scheduler link carries two loop commands in and one out, and the buffers of its 673 ports
# take more room than its own cells, so its core is sized for both.
ifeq ($(UNIT),hoh_scheduler_link)
export CORE_UTILIZATION = 20
endif
# The synchronizers have five cells, whose core at any utilization is narrower than one pitch
# of the power straps, so they get a fixed core of 10 um.
ifneq ($(filter $(UNIT),hoh_sync_2ff hoh_reset_sync),)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 14 14
export CORE_AREA = 2 2 12 12
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# The scheduler's loop-command ready leaves through the queue's start decision within the output
# budget, and routing takes back what the repair after the tree gains there, so that repair aims
# 60 ps past the clock.
ifeq ($(UNIT),hoh_window_sched)
export SETUP_SLACK_MARGIN = 60
endif

# The register block takes status inputs straight into its capture registers, where routing
# took back what the hold repair after the tree had gained at the fast corner, so that repair
# aims 20 ps past hold.
ifeq ($(UNIT),hoh_regs)
export HOLD_SLACK_MARGIN = 20
endif

# In the channel estimator the RAM macros take the clock early on the tree and the registers of
# their read data late, and detailed routing takes about 30 ps back from the hold that the repair
# leaves on those paths at the slow corner, so that repair aims 70 ps past the hold check.
ifeq ($(UNIT),hoh_chan_est)
export HOLD_SLACK_MARGIN = 70
endif

# The cell control has about 8,800 ports, more than every second track of its edges holds.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# port delays from the clock arrival at the unit's registers, then the repair after the tree
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(CONFIG_DIR)cts_io_budget.tcl

# slack at each corner and the unrouted nets, read by the results table
export POST_FINAL_REPORT_TCL = $(CONFIG_DIR)corners.tcl

# layout of one synthesized top; the design is named on the command line
# (DESIGN_NAME=mgz_out) and its netlist given as SYNTH_NETLIST_FILES
MGZ_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= mgz_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(MGZ_SYN_DIR)/mgz.sdc
# port delays count from the clock pin of one of the design's registers
export MGZ_PORTS_FROM_PIN = 1

# every macro that the RAM wrappers can pick
MGZ_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram_256x64 fakeram7_256x256 \
	fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MGZ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MGZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# timed for setup at the slow corner and for hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the BCH decoder's syndrome and Chien matrices are bound by wires, and at
# 45% its global route overflowed on 7% of the tracks
MGZ_UTILIZATION_mgz_bch = 25
MGZ_DENSITY_mgz_bch = 0.35
# The LDPC core's global route overflowed at the signal pins of its tightly
# packed register files: on 1.4% of the die at 45%, and still on 0.9% at 35%,
# beside the edge-sign RAM's macros, so its macros keep wider channels.
MGZ_UTILIZATION_mgz_ldpc = 35
MGZ_DENSITY_mgz_ldpc = 0.50
MGZ_HALO_mgz_ldpc = 6 6
# the whole small build overflowed on 5.3% of the die at 45%, worst between
# the check-message RAM's macros
MGZ_UTILIZATION_mgz_top = 35
MGZ_DENSITY_mgz_top = 0.50
MGZ_HALO_mgz_top = 6 6
export CORE_UTILIZATION ?= $(or $(MGZ_UTILIZATION_$(DESIGN_NAME)),45)
export PLACE_DENSITY ?= $(or $(MGZ_DENSITY_$(DESIGN_NAME)),0.60)
export MACRO_PLACE_HALO = $(or $(MGZ_HALO_$(DESIGN_NAME)),2 2)

# repair every failing end, with a little margin for the routed parasitics
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 10

# recovery and removal are timed once the reset nets are buffered
export PRE_CTS_TCL = $(MGZ_SYN_DIR)/pnr_reset_timing.tcl
# per-corner slack, wiring and cell counts for the report script
export POST_FINAL_REPORT_TCL = $(MGZ_SYN_DIR)/pnr_signoff.tcl

# units with wide ports need every track for their pins
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

CFEC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DESIGN
# CFEC_BUILD names the synthesis run under build/synth (default_L8, or units/cfec_regs with
# DESIGN_NAME=cfec_regs).
CFEC_BUILD ?= default_L8

export PLATFORM            = asap7
export DESIGN_NAME        ?= cfec_top
export DESIGN_NICKNAME    ?= $(notdir $(CFEC_BUILD))
export SYNTH_NETLIST_FILES = $(CFEC_ROOT)/build/synth/$(CFEC_BUILD)/netlist.v
export SDC_FILE            = $(CFEC_ROOT)/syn/cfec.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY  = fake.*
# With a halo of 2 um the router left spacing faults at register-file pins that faced the next
# macro 2.3 um away, so the macros keep the platform's own halo.
export MACRO_PLACE_HALO = 10 10
export POST_MACRO_PLACE_TCL = $(CFEC_ROOT)/syn/macro_snap.tcl

# CORNERS
# The macros have one Liberty view, so both corners time them with it.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_MARGIN      ?= 2
export PLACE_DENSITY    ?= 0.60

# TIMING REPAIR
# Hold is repaired to 45 ps above zero, because routing takes up to about 33 ps of hold from the
# decision-memory write data into the register-file macros at BC. With 30 ps the decoder-only
# build missed by 2.7 ps there. With 60 ps, and the port delays and hold uncertainty that
# syn/cfec.sdc had then, the repair reached its buffer limit sooner and left more behind.
export HOLD_SLACK_MARGIN  ?= 45
export SETUP_SLACK_MARGIN ?= 0
export PRE_CTS_TCL         = $(CFEC_ROOT)/syn/reset_timing.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(CFEC_ROOT)/tools/final_report.tcl

# RUN
export NUM_CORES ?= $(shell nproc)

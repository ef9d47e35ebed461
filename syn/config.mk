CFEC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DESIGN
CFEC_L       ?= 8
CFEC_ENCODER ?= 1

export PLATFORM           = asap7
export DESIGN_NAME       ?= cfec_top
export DESIGN_NICKNAME   ?= cfec_L$(CFEC_L)_enc$(CFEC_ENCODER)
export VERILOG_FILES      = $(addprefix $(CFEC_ROOT)/,$(shell grep -v -e '^\s*$$' -e '^\s*\#' $(CFEC_ROOT)/rtl/cfec.f))
export VERILOG_TOP_PARAMS = L $(CFEC_L) ENCODER $(CFEC_ENCODER)
export SDC_FILE           = $(CFEC_ROOT)/syn/cfec.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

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

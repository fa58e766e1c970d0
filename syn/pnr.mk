# UNIT
# The layout runs one unit at a time (apf_<UNIT>), and UNIT=top synthesizes the whole
# reduced build for the gate-level check.
ifeq ($(strip $(UNIT)),)
$(error pnr.mk: UNIT is not set)
endif
export PLATFORM = asap7
export DESIGN_NAME = apf_$(UNIT)
export DESIGN_NICKNAME = $(DESIGN_NAME)

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# SOURCES
# At the reduced sizes the RAM wrapper builds both tables from flops.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v -e '^\s*$$' -e '^\s*//' $(REPO_DIR)/rtl/apf.f))
export SDC_FILE = $(SYN_DIR)/pnr.sdc
export VERILOG_DEFINES = -DAPF_ASAP7 -DAPF_SMALL

# SYNTHESIS
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# LAYOUT
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

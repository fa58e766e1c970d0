export PLATFORM = asap7
export DESIGN_NAME = apf_top
export DESIGN_NICKNAME = apf

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# SOURCES
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v -e '^\s*$$' -e '^\s*//' $(REPO_DIR)/rtl/apf.f))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# SYNTHESIS
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
# Map with the area script. The speed script's abc run on this design was still
# going after an hour, while the area script finishes synthesis in 25 minutes.
export ABC_AREA = 1

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# LAYOUT
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

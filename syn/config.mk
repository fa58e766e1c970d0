export PLATFORM = asap7
export DESIGN_NAME = apf_top
export DESIGN_NICKNAME = apf

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# SOURCES
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v -e '^\s*$$' -e '^\s*//' $(REPO_DIR)/rtl/apf.f))
export SDC_FILE = $(SYN_DIR)/constraint.sdc
export VERILOG_DEFINES = -DAPF_ASAP7

# MACROS
# The pattern history table is one fakeram7_2048x39 and each way of the
# successor table eight fakeram_256x128 tiles, chosen by the RAM wrapper.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib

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

# stock OpenROAD flow on ASAP7; DESIGN_NAME selects the block (mdn_subch by default)
export PLATFORM = asap7
export DESIGN_NAME ?= mdn_subch
export DESIGN_NICKNAME = $(DESIGN_NAME)

SYN_ROOT := $(dir $(lastword $(MAKEFILE_LIST)))
REPO_ROOT := $(abspath $(SYN_ROOT)/..)
export VERILOG_FILES = $(shell $(REPO_ROOT)/scripts/rtl_files.sh --synth)
export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export SYNTH_SLANG_ARGS = --unroll-limit=1000000

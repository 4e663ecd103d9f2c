export PLATFORM        = asap7
export DESIGN_NAME     = mkc_iocu
export DESIGN_NICKNAME = mkc_iocu

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# SOURCES
# The file list is relative to RTL_ROOT, which make synth points at its own copy of rtl/.
export RTL_ROOT ?= $(abspath $(SYN_DIR)/..)
RTL_FILE_LIST   ?= $(RTL_ROOT)/rtl/mkc_iocu.f
RTL_LIST_WORDS  := $(shell sed -e 's://.*$$::' $(RTL_FILE_LIST))

export VERILOG_FILES        = $(addprefix $(RTL_ROOT)/,$(filter %.sv %.v,$(RTL_LIST_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(RTL_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(RTL_LIST_WORDS))))
export VERILOG_DEFINES      = -DMKC_ASAP7_MACROS
export SDC_FILE             = $(SYN_DIR)/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
# FSM extraction is skipped. On the flattened design it stalled on index
# registers loaded from wide one-hot pickers (lookup_burst_q, for one).
export SYNTH_ARGS         = -noabc -nofsm
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE    :=

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_64x64.lib \
                         $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

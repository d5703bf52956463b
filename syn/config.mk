# Hingham-SpMM flow configuration, ASAP7
# HGM_BUILD selects the full build (make synth) or the reduced build (make pnr).

export PLATFORM = asap7
export DESIGN_NAME = hgm_top
export DESIGN_NICKNAME = hgm_$(HGM_BUILD)

HGM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell bash $(HGM_ROOT)/syn/filelist.sh $(HGM_ROOT)/rtl/hgm_top.f | sed 's|rtl/|$(HGM_ROOT)/rtl/|g')
export VERILOG_DEFINES = -D HGM_ASAP7_MACROS
export SDC_FILE = $(HGM_ROOT)/syn/constraint.sdc

ifeq ($(HGM_BUILD),reduced)
export VERILOG_TOP_PARAMS = NUM_QUEUES 4 RB_SLOTS 64 NUM_TAGS 16 ACC_VECTORS 64 CSR_CHUNKS 16
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

# Register-file macros behind hgm_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

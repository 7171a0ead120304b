# Shared by every unit. DESIGN_NAME picks the unit and rtl/<DESIGN_NAME>.f its
# files, unless ITH_LIST names another list.

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ITH_ROOT := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7

export DESIGN_NAME ?= ith_specdwt
export DESIGN_NICKNAME = $(DESIGN_NAME)
export ITH_LIST ?= $(ITH_ROOT)/rtl/$(DESIGN_NAME).f

# RTL, with the RAM wrappers swapped for their macro versions
export VERILOG_FILES := $(shell $(SYN_DIR)/filelist.sh $(ITH_LIST))
export VERILOG_INCLUDE_DIRS = $(ITH_ROOT)/rtl
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Empty on purpose, so adders are mapped by abc with the rest of the logic
export ADDER_MAP_FILE :=

# RAM macros
FAKERAMS = fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39 \
           fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export GDS_ALLOW_EMPTY = fake.*
# The fakeram pins all sit on one long side, so the halo across that side
# leaves rows between macro columns for the drivers and hold buffers of the
# macro inputs. A 2 um halo left no row there, because rows stop 2 um short
# of a macro.
export MACRO_PLACE_HALO = 4 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ith_mem is mapped module by module, as inside the whole top. Flat, abc
# merges its arbiter with the quota flags in front and the counts behind,
# which hides the grant path that the top sees.
ifeq ($(DESIGN_NAME),ith_mem)
export SYNTH_HIERARCHICAL ?= 1
endif

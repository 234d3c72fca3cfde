# Stock flow settings for sfu_top on ASAP7, and for another top of this
# repository when a config names it before including this file

SFU_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SFU_TOP ?= sfu_top
SFU_FILE_LIST ?= rtl/sfu.f
SFU_MACROS ?= 1

export DESIGN_NAME = $(SFU_TOP)
export PLATFORM = asap7

# sources from the block's file list and the unit lists it names, whose
# paths count from the repository root
SFU_FILE_LISTS := $(shell sed -n 's/^-f //p' $(SFU_ROOT)/$(SFU_FILE_LIST))
SFU_SOURCES := $(foreach list,$(SFU_FILE_LISTS) $(SFU_FILE_LIST),$(shell grep -v '^[+-]' $(SFU_ROOT)/$(list)))

# A unit list may name a file that another list names too, so we keep the
# first of each.
sfu_unique = $(if $1,$(firstword $1) $(call sfu_unique,$(filter-out $(firstword $1),$1)))
export VERILOG_FILES = $(addprefix $(SFU_ROOT)/,$(call sfu_unique,$(SFU_SOURCES)))
export VERILOG_INCLUDE_DIRS = $(SFU_ROOT)/rtl/include
export VERILOG_DEFINES = -D SFU_ASAP7_MACROS
export SDC_FILE = $(SFU_ROOT)/syn/$(SFU_TOP).sdc

# register-file banks and the one-port delay buffer
ifeq ($(SFU_MACROS),1)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib

# the macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*
endif

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# per-corner slack and unrouted nets for the sign-off summary
export POST_FINAL_REPORT_TCL = $(SFU_ROOT)/syn/signoff_figures.tcl

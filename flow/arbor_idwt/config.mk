# OpenROAD flow settings for arbor_idwt on ASAP7: one 400 MHz clock, the six
# tile-memory banks in fakeram7_2048x39 macros, and four fakeregfile_64x64:
# the occupancy bitmap and the vertical unit's three per-column state files
# (one per lane). PIX_W selects the parameter set (8 by default, 12 for the
# widest words); MAX_TILE stays 64, the only size the wrappers map.

ARBOR_FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ARBOR_REPO := $(abspath $(ARBOR_FLOW_DIR)/../..)
ARBOR_RTL := $(ARBOR_REPO)/rtl
PIX_W ?= 8

include $(ARBOR_FLOW_DIR)/../asap7.mk

export DESIGN_NAME = arbor_idwt
export DESIGN_NICKNAME = arbor_idwt
export FLOW_VARIANT = pix$(PIX_W)

# The design's file list (paths relative to rtl/) and the macros' models,
# which synthesis reads as the black boxes of the macros. The block reuses
# arbor-dwt's configuration unit, so both block folders are on the include
# path.
export VERILOG_FILES = $(addprefix $(ARBOR_RTL)/,$(shell grep -v '^\s*\#' $(ARBOR_RTL)/arbor_idwt/arbor_idwt.f)) \
  $(ARBOR_RTL)/common/asap7/fakeram7_2048x39.v \
  $(ARBOR_RTL)/common/asap7/fakeregfile_64x64.v
export VERILOG_INCLUDE_DIRS = $(ARBOR_RTL)/arbor_idwt $(ARBOR_RTL)/arbor_dwt
export VERILOG_DEFINES = -D ARBOR_ASAP7
export VERILOG_TOP_PARAMS = PIX_W $(PIX_W)
export SDC_FILE = $(ARBOR_FLOW_DIR)/constraint.sdc

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

# Six 20.3 x 166.6 um banks (20,300 um2), four 8.4 x 28.0 um register files
# (940 um2) and a few thousand um2 of standard cells: the core is as tall as
# a bank with its halo and the power rings, and wide enough for the six
# banks side by side (24.3 um each with the halo) and, beside them, the four
# register files (12.4 x 32.0 um each with the halo, one column of them is
# 128 um tall) and the logic.
export DIE_AREA = 0 0 240 190
export CORE_AREA = 2 2 238 188

# OpenROAD flow settings for arbor_t1enc on ASAP7: one 400 MHz clock, the four
# code-block banks and the two state banks in fakeram7_2048x39 macros. MAG_W
# selects the parameter set (17 by default, arbor-dwt's widest coefficients).

ARBOR_FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ARBOR_REPO := $(abspath $(ARBOR_FLOW_DIR)/../..)
ARBOR_RTL := $(ARBOR_REPO)/rtl
MAG_W ?= 17

include $(ARBOR_FLOW_DIR)/../asap7.mk

export DESIGN_NAME = arbor_t1enc
export DESIGN_NICKNAME = arbor_t1enc
export FLOW_VARIANT = mag$(MAG_W)

# The design's file list (paths relative to rtl/) and the macro's model,
# which synthesis reads as the black box of the macro.
export VERILOG_FILES = $(addprefix $(ARBOR_RTL)/,$(shell grep -v '^\s*\#' $(ARBOR_RTL)/arbor_t1enc/arbor_t1enc.f)) \
  $(ARBOR_RTL)/common/asap7/fakeram7_2048x39.v
export VERILOG_INCLUDE_DIRS = $(ARBOR_RTL)/arbor_t1enc
export VERILOG_DEFINES = -D ARBOR_ASAP7
export VERILOG_TOP_PARAMS = MAG_W $(MAG_W)
export SDC_FILE = $(ARBOR_FLOW_DIR)/constraint.sdc

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

# Six 20.3 x 166.6 um macros (20,300 um2) and the modeller's and MQ coder's
# standard cells: the core is as tall as a macro with its halo and the power
# rings, and wide enough for the six macros side by side (24.3 um each with
# the halo) and the logic beside them.
export DIE_AREA = 0 0 250 190
export CORE_AREA = 2 2 248 188

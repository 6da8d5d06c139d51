# OpenROAD flow settings for arbor-dwt on ASAP7: one 400 MHz clock, the three
# tile memories in fakeram7_2048x39 macros. Run through `make pnr`; PIX_W
# selects the parameter set (8 by default, 12 for the widest words).

ARBOR_FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ARBOR_REPO := $(abspath $(ARBOR_FLOW_DIR)/../..)
ARBOR_RTL := $(ARBOR_REPO)/rtl
PIX_W ?= 8

include $(ARBOR_FLOW_DIR)/../asap7.mk

export DESIGN_NAME = arbor_dwt
export DESIGN_NICKNAME = arbor_dwt
export FLOW_VARIANT = pix$(PIX_W)

# The design's file list (paths relative to rtl/) and the macro's model,
# which synthesis reads as the black box of the macro.
export VERILOG_FILES = $(addprefix $(ARBOR_RTL)/,$(shell grep -v '^\s*\#' $(ARBOR_RTL)/arbor_dwt/arbor_dwt.f)) \
  $(ARBOR_RTL)/common/asap7/fakeram7_2048x39.v
export VERILOG_INCLUDE_DIRS = $(ARBOR_RTL)/arbor_dwt
export VERILOG_DEFINES = -D ARBOR_ASAP7
export VERILOG_TOP_PARAMS = PIX_W $(PIX_W)
export SDC_FILE = $(ARBOR_FLOW_DIR)/constraint.sdc
# The global-route stage's hold repair aims higher at the output ports than
# the constraint (the reason is in the first script); sign-off uses the
# constraint.
export PRE_GLOBAL_ROUTE_TCL = $(ARBOR_FLOW_DIR)/grt_output_hold_pre.tcl
export POST_GLOBAL_ROUTE_TCL = $(ARBOR_FLOW_DIR)/grt_output_hold_post.tcl

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

# Three 20.3 x 166.6 um macros (10,200 um2) and about 3,000 um2 of standard
# cells: the core is as tall as a macro with its halo and the power rings,
# and wide enough for the macros side by side and the logic beside them.
export DIE_AREA = 0 0 160 190
export CORE_AREA = 2 2 158 188

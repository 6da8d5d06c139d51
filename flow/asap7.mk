# Settings every arbor block shares in the stock OpenROAD flow on ASAP7,
# included by flow/<block>/config.mk.

export PLATFORM = asap7
export SYNTH_HDL_FRONTEND = slang
# The flow's settings for arithmetic on ASAP7: -noabc drops the generic ABC
# pass of synth (the Liberty mapping still runs), and an empty ADDER_MAP_FILE
# keeps the platform's ripple full-adder cells out of the adders, so Yosys
# builds them with its own parallel-prefix carry logic.
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Setup is signed off at the slow corner, hold at the fast one; the macros'
# Liberty views join both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.55
# Hold is repaired before routing on estimated wires; the routed wires move
# a repaired path by a few ps, so the repair aims 25 ps above zero (the clock
# and its uncertainty stay as constrained).
export HOLD_SLACK_MARGIN = 25

export NUM_CORES ?= $(shell nproc)

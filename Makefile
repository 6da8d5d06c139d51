# arbor: lint, elaboration, tests, coverage, proofs, mutants and layout of the
# blocks under rtl/. `make lint elab test coverage formal mutants` is what CI
# runs; `make pnr` is the release layout.

RTL_DIR := rtl
# Blocks checked by lint, elab and test; each has rtl/<block>/<block>.f and
# rtl/<block>/<block>_chk.f.
BLOCKS := arbor_dwt arbor_idwt arbor_t1enc
# Every block folder is on the include path (a block may instantiate another
# block's unit, and with it that block's include file).
INCLUDE_DIRS := $(addprefix $(RTL_DIR)/,$(BLOCKS))
filelist = $(addprefix $(RTL_DIR)/,$(shell grep -v '^\s*\#' $(RTL_DIR)/$(1)/$(2)))
design = $(call filelist,$(1),$(1).f)
checkers = $(call filelist,$(1),$(1)_chk.f)
# Parameter sets checked by lint and elab, per block: the default and the
# widest input (arbor_t1enc: the default and both ends of its magnitude range).
PARAMS_arbor_dwt := PIX_W=8 PIX_W=12
PARAMS_arbor_idwt := PIX_W=8 PIX_W=12
PARAMS_arbor_t1enc := MAG_W=17 MAG_W=8 MAG_W=18
# Test-plan cover points, compiled into coverage builds and lint only.
COVER_arbor_dwt := $(RTL_DIR)/arbor_dwt/chk/arbor_dwt_cover.sv
COVER_arbor_idwt := $(RTL_DIR)/arbor_idwt/chk/arbor_idwt_cover.sv
COVER_arbor_t1enc := $(RTL_DIR)/arbor_t1enc/chk/arbor_t1enc_cover.sv
HDL = $(sort $(foreach block,$(BLOCKS),$(call design,$(block)) $(call checkers,$(block)) $(COVER_$(block))) \
  $(wildcard $(addsuffix /*.vh,$(INCLUDE_DIRS))))

BUILD ?= build
JOBS ?= $(shell nproc)
PYTEST ?= python3 -m pytest
export ARBOR_BUILD := $(abspath $(BUILD))

.PHONY: all lint lint-verilator lint-slang lint-format elab test coverage formal mutants clean

all: lint elab test

lint: lint-verilator lint-slang lint-format lint-asap7

# Verilator -Wall over each block's design with its bound checkers. Waivers
# are inline, each with its reason beside it.
lint-verilator: $(addprefix lint-verilator-,$(BLOCKS))
lint-verilator-%:
	@for param in $(PARAMS_$*); do \
	  echo "verilator -Wall $* $$param"; \
	  verilator --lint-only -Wall --assert $(addprefix -I,$(INCLUDE_DIRS)) --top-module $* \
	    -G$$param $(call design,$*) $(call checkers,$*) $(COVER_$*) || exit 1; \
	done

# slang twice per block: the design alone as Verilog-2005, then with the
# SystemVerilog checkers bound in. Any warning fails.
lint-slang: $(addprefix lint-slang-,$(BLOCKS))
lint-slang-%:
	@for param in $(PARAMS_$*); do \
	  echo "slang Verilog-2005 $* $$param"; \
	  slang --std 1364-2005 -Werror $(addprefix -I ,$(INCLUDE_DIRS)) --top $* -G $$param \
	    $(call design,$*) || exit 1; \
	  echo "slang design and checkers $* $$param"; \
	  slang -Werror $(addprefix -I ,$(INCLUDE_DIRS)) --top $* -G $$param \
	    $(call design,$*) $(call checkers,$*) $(COVER_$*) || exit 1; \
	done

# verible checks one file per call in --verify mode.
lint-format:
	@for file in $(HDL); do \
	  verible-verilog-format --verify $$file || { echo "format: $$file"; exit 1; }; \
	done

# Yosys reads each block through slang and fails on any latch, combinational
# loop, undriven or multiply driven net.
elab: $(addprefix elab-,$(BLOCKS))
	@echo "elab: no latch, loop, undriven or multiply driven net"
elab-%:
	@mkdir -p $(BUILD)/elab
	@for param in $(PARAMS_$*); do \
	  echo "yosys elab $* $$param"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*_$$(echo $$param | tr = _).log -p " \
	    read_slang $(addprefix -I ,$(INCLUDE_DIRS)) --top $* -G $$param $(call design,$*); \
	    hierarchy -check -top $*; \
	    proc; \
	    flatten; \
	    opt_clean; \
	    check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" || exit 1; \
	done

# Model checks, unit tests and top-level tests of every block; results in
# $(BUILD)/test-results.xml. SOAK_SEEDS=N adds N seeds to arbor-dwt's
# constrained-random soak (a release runs many; CI runs the named ones).
SOAK_SEEDS ?= 0
export ARBOR_SOAK_SEEDS := $(SOAK_SEEDS)
test:
	@mkdir -p $(BUILD)
	$(PYTEST) -n $(JOBS) -q -rfEX tests --junitxml=$(BUILD)/test-results.xml

# arbor-dwt: line and branch coverage of the RTL and the test-plan cover
# points, merged over every unit and top-level run; fails below the
# requirements' 90 %, on a cover point never hit, or on data that is missing
# or does not parse.
COV_BUILD := $(abspath $(BUILD))/cov
coverage:
	rm -rf $(COV_BUILD)
	ARBOR_BUILD=$(COV_BUILD) ARBOR_COVERAGE=1 $(PYTEST) -n $(JOBS) -q -rfEX tests/arbor_dwt/unit tests/arbor_dwt/top
	ARBOR_BUILD=$(COV_BUILD) python3 tests/arbor_dwt/cover/report.py

# arbor-dwt: SymbiYosys proofs of the key control properties; any task that
# is not PASS (failed, undecided, timed out, missing) fails.
formal:
	FORMAL_BUILD=$(abspath $(BUILD))/formal FORMAL_JOBS=$(JOBS) tests/arbor_dwt/formal/run.sh

# arbor-dwt: deliberate test bugs, one-line RTL faults
# (tests/arbor_dwt/mutants/mutants.tsv), each run against its killing test on
# a copy of the RTL; fails on a survivor, a build error, a time-out or an
# unproved equivalence.
mutants:
	MUTANT_BUILD=$(abspath $(BUILD))/mutants MUTANT_JOBS=$(JOBS) python3 tests/arbor_dwt/mutants/run.py

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------------------
# ASAP7 build and layout of arbor-dwt
# ---------------------------------------------------------------------------

# The project's simulation models of the ASAP7 macros, and the ASAP7
# configuration of each block (ARBOR_ASAP7 maps the memory wrappers to the
# macros): format, Verilator -Wall with the bound checkers and slang as
# Verilog-2005, at each block's parameter sets.
ASAP7_MODELS := $(sort $(wildcard $(RTL_DIR)/common/asap7/*.v))
ASAP7_RAM := $(RTL_DIR)/common/asap7/fakeram7_2048x39.v
ASAP7_RF := $(RTL_DIR)/common/asap7/fakeregfile_64x64.v
ASAP7_MODELS_arbor_dwt := $(ASAP7_RAM)
ASAP7_MODELS_arbor_idwt := $(ASAP7_RAM) $(ASAP7_RF)
ASAP7_MODELS_arbor_t1enc := $(ASAP7_RAM)
lint-asap7: $(addprefix lint-asap7-,$(BLOCKS))
	@for file in $(ASAP7_MODELS); do \
	  verible-verilog-format --verify $$file || { echo "format: $$file"; exit 1; }; \
	done
lint-asap7-%:
	@for param in $(PARAMS_$*); do \
	  echo "verilator -Wall $* ARBOR_ASAP7 $$param"; \
	  verilator --lint-only -Wall --assert -DARBOR_ASAP7 $(addprefix -I,$(INCLUDE_DIRS)) --top-module $* \
	    -G$$param $(call design,$*) $(ASAP7_MODELS_$*) $(call checkers,$*) $(COVER_$*) || exit 1; \
	  echo "slang Verilog-2005 $* ARBOR_ASAP7 $$param"; \
	  slang --std 1364-2005 -Werror -D ARBOR_ASAP7 $(addprefix -I ,$(INCLUDE_DIRS)) --top $* -G $$param \
	    $(call design,$*) $(ASAP7_MODELS_$*) || exit 1; \
	done

# make pnr: the stock OpenROAD flow (FLOW_HOME, from the environment) on
# ASAP7 in $(BUILD)/pnr at PIX_W (8 by default; PIX_W=12 for the widest
# words), then the sign-off check of its reports and the two gate-level
# checks of its netlist. Each of those also runs alone once the flow has
# finished: pnr-check, gate-tile, gate-reset. Not part of CI.
PIX_W ?= 8
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CONFIG := $(abspath flow/arbor_dwt/config.mk)
PNR_RESULTS = $(PNR_DIR)/results/asap7/arbor_dwt/pix$(PIX_W)
# The flow's make, with none of this make's flags or variables.
PNR_MAKE = cd $(PNR_DIR) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) PIX_W=$(PIX_W)
# The gate-level checks simulate the routed netlist, the one written to GDS
# (synthesis plus the flow's buffering, resizing, clock tree and hold
# repair); GATE_NETLIST=<file> runs them on another, such as 1_2_yosys.v.
GATE_NETLIST ?= $(PNR_RESULTS)/6_final.v
GATE_BUILD := $(abspath $(BUILD))/gate
# Wall-clock limit of one gate-level tile (it takes minutes); a time-out fails.
GATE_TIMEOUT ?= 7200

.PHONY: lint-asap7 pnr pnr-flow pnr-check gate-tile gate-reset flow-home

flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "pnr: FLOW_HOME must name the OpenROAD flow's folder"; exit 1; }

# The flow's output goes to $(PNR_DIR)/flow_pix$(PIX_W).log.
pnr-flow: flow-home
	@mkdir -p $(PNR_DIR)
	@echo "pnr: OpenROAD flow, PIX_W=$(PIX_W), log in $(PNR_DIR)/flow_pix$(PIX_W).log"
	@start=$$(date +%s); \
	( $(PNR_MAKE) ) > $(PNR_DIR)/flow_pix$(PIX_W).log 2>&1 || \
	  { tail -40 $(PNR_DIR)/flow_pix$(PIX_W).log; echo "pnr: the flow failed (PIX_W=$(PIX_W))"; exit 1; }; \
	echo "pnr: flow done in $$(( $$(date +%s) - start )) s"

# Every check runs even when one before it fails; make pnr fails if any does.
pnr: pnr-flow
	$(MAKE) -k pnr-check gate-tile gate-reset PIX_W=$(PIX_W)

# Sign-off: flow/signoff_sta.tcl times the final database with extracted
# parasitics: setup and hold at WC and at BC, and at each corner the worst hold
# from the inputs other than the reset, to the outputs and from the reset.
# flow/check_pnr.py then fails on an unrouted net, global-route overflow, a DRC
# violation, an error in the flow's logs, a clock other than 2,500 ps, a
# check_setup warning, a stale report, or any of those slacks negative,
# missing, repeated, without a timed path or unparsable.
pnr-check: flow-home
	@( $(PNR_MAKE) run RUN_SCRIPT=$(abspath flow/signoff_sta.tcl) RUN_LOG_NAME_STEM=6_signoff ) \
	  > $(PNR_DIR)/signoff_pix$(PIX_W).log 2>&1 || \
	  { tail -20 $(PNR_DIR)/signoff_pix$(PIX_W).log; echo "pnr-check: sign-off timing did not run"; exit 1; }
	python3 flow/check_pnr.py $(PNR_RESULTS)

gate-tile: flow-home
	timeout $(GATE_TIMEOUT) python3 tests/arbor_dwt/gate/run_gate.py tile --netlist $(GATE_NETLIST) \
	  --pix-w $(PIX_W) --build-dir $(GATE_BUILD)

gate-reset: flow-home
	python3 tests/arbor_dwt/gate/run_gate.py reset --netlist $(GATE_NETLIST) \
	  --pix-w $(PIX_W) --build-dir $(GATE_BUILD)

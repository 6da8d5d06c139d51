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

lint: lint-verilator lint-slang lint-format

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

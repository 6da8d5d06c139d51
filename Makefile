# arbor-dwt: lint, elaboration and tests. `make lint elab test` is what CI runs.

RTL_DIR := rtl
DESIGN := $(addprefix $(RTL_DIR)/,$(shell grep -v '^\s*\#' $(RTL_DIR)/arbor_dwt.f))
CHECKERS := $(addprefix $(RTL_DIR)/,$(shell grep -v '^\s*\#' $(RTL_DIR)/arbor_dwt_chk.f))
# Test-plan cover points: compiled into coverage builds only.
COVER := $(RTL_DIR)/chk/arbor_dwt_cover.sv
HDL := $(DESIGN) $(CHECKERS) $(COVER) $(RTL_DIR)/arbor_dwt_defs.vh
TOP := arbor_dwt
# Parameter sets checked by lint and elab: the default and the widest input.
PIX_WIDTHS := 8 12

BUILD ?= build
JOBS ?= $(shell nproc)
PYTEST ?= python3 -m pytest
export ARBOR_BUILD := $(abspath $(BUILD))

.PHONY: all lint lint-verilator lint-slang lint-format elab test coverage formal mutants clean

all: lint elab test

lint: lint-verilator lint-slang lint-format

# Verilator -Wall over the design and its bound checkers. Waivers are inline,
# each with its reason beside it.
lint-verilator:
	@for pix_w in $(PIX_WIDTHS); do \
	  echo "verilator -Wall PIX_W=$$pix_w"; \
	  verilator --lint-only -Wall --assert -I$(RTL_DIR) --top-module $(TOP) \
	    -GPIX_W=$$pix_w $(DESIGN) $(CHECKERS) $(COVER) || exit 1; \
	done

# slang twice: the design alone as Verilog-2005, then with the SystemVerilog
# checkers bound in. Any warning fails.
lint-slang:
	@for pix_w in $(PIX_WIDTHS); do \
	  echo "slang Verilog-2005 design PIX_W=$$pix_w"; \
	  slang --std 1364-2005 -Werror -I $(RTL_DIR) --top $(TOP) -G PIX_W=$$pix_w \
	    $(DESIGN) || exit 1; \
	  echo "slang design and checkers PIX_W=$$pix_w"; \
	  slang -Werror -I $(RTL_DIR) --top $(TOP) -G PIX_W=$$pix_w \
	    $(DESIGN) $(CHECKERS) $(COVER) || exit 1; \
	done

# verible checks one file per call in --verify mode.
lint-format:
	@for file in $(HDL); do \
	  verible-verilog-format --verify $$file || { echo "format: $$file"; exit 1; }; \
	done

# Yosys reads the whole design through slang and fails on a latch, a
# combinational loop, an undriven or a multiply driven net.
elab:
	@mkdir -p $(BUILD)/elab
	@for pix_w in $(PIX_WIDTHS); do \
	  echo "yosys elab PIX_W=$$pix_w"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys_pix$$pix_w.log -p " \
	    read_slang -I $(RTL_DIR) --top $(TOP) -G PIX_W=$$pix_w $(DESIGN); \
	    hierarchy -check -top $(TOP); \
	    proc; \
	    flatten; \
	    opt_clean; \
	    check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" || exit 1; \
	done
	@echo "elab: no latch, loop, undriven or multiply driven net"

# Unit, model and top-level tests; results in $(BUILD)/test-results.xml.
test:
	@mkdir -p $(BUILD)
	$(PYTEST) -n $(JOBS) -q -rfEX tests --junitxml=$(BUILD)/test-results.xml

# Line and branch coverage of the RTL and the test-plan cover points, merged
# over every unit and top-level run; fails below the requirements' 90 %, on
# a cover point never hit, or on data that is missing or does not parse.
COV_BUILD := $(abspath $(BUILD))/cov
coverage:
	rm -rf $(COV_BUILD)
	ARBOR_BUILD=$(COV_BUILD) ARBOR_COVERAGE=1 $(PYTEST) -n $(JOBS) -q -rfEX tests/unit tests/top
	ARBOR_BUILD=$(COV_BUILD) python3 tests/cover/report.py

# SymbiYosys proofs of the key control properties (tests/formal); any task
# that is not PASS (failed, undecided, timed out, missing) fails.
formal:
	FORMAL_BUILD=$(abspath $(BUILD))/formal FORMAL_JOBS=$(JOBS) tests/formal/run.sh

# Deliberate test bugs: one-line RTL faults (tests/mutants/mutants.tsv), each
# run against its killing test on a copy of the RTL; fails on a survivor, a
# build error, a time-out or an unproved equivalence.
mutants:
	MUTANT_BUILD=$(abspath $(BUILD))/mutants MUTANT_JOBS=$(JOBS) python3 tests/mutants/run.py

clean:
	rm -rf $(BUILD)

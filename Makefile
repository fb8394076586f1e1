# Inconnu-TSN build and test entry points

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)
PYTHON    ?= python3
SBY       ?= sby

RTL_F     := rtl/icn_switch.f
MODELS_F  := rtl/sim_models.f
UNITS     := $(notdir $(wildcard dv/unit/*))
TOP_TESTS := $(shell sed -e 's/#.*//' dv/tests/top_tests.txt 2>/dev/null)

VFLAGS    := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -O2 -CFLAGS -O1
LINT_WAIVE := rtl/lint.vlt

# C++ compiler cache in the build folder, used when ccache is installed. A mutant copy inherits
# CCACHE_DIR from the main build, so it recompiles only the files its change touches. Unit
# testbenches are not grouped into larger files for the same reason.
export OBJCACHE ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
OBJCACHE  := $(OBJCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
VFLAGS    += --output-groups 0

.PHONY: all lint elab test unit mutants reg-header model formal clean

all: lint elab test

# Lint: full build and the layout configuration
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -f $(RTL_F) -f $(MODELS_F) --top-module icn_switch
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) rtl/lint_layout.vlt -f $(RTL_F) -f $(MODELS_F) \
	    --top-module icn_switch -GNUM_SPUR=4 -GNUM_TRUNK=1
	$(SLANG) -f $(RTL_F) -f $(MODELS_F) --top icn_switch
	$(SLANG) -f $(RTL_F) -f $(MODELS_F) --top icn_switch -G NUM_SPUR=4 -G NUM_TRUNK=1

# Elaboration: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab.log -c syn/elab.tcl

include dv/model/model.mk
include dv/tb/top.mk
include syn/synth.mk
include dv/coverage/coverage.mk

# Unit testbenches: dv/unit/NAME/files.f with top module tb_NAME
build-unit-%:
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VFLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	    -Mdir $(BUILD)/unit/$* -o tb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
	    || (tail -30 $(BUILD)/unit/$*/build.log; exit 1)

unit-%: build-unit-%
	cd $(BUILD)/unit/$* && ./tb_$* +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1; \
	    rc=$$?; tail -5 run.log; grep -q '^TEST PASSED' run.log && [ $$rc -eq 0 ]

# Murphi models, run outside CI; a run past five minutes fails
MODELS := merge_link frer_pipeline

model: $(addprefix model-,$(MODELS))

model-%:
	@mkdir -p $(BUILD)/model
	rumur --deadlock-detection off --output $(BUILD)/model/$*.c dv/model_check/$*.m
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout 300 $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1 \
	    || (grep -v 'thread\|constraints' $(BUILD)/model/$*.log | tail -40; exit 1)
	@grep -h 'No error found\|states,' $(BUILD)/model/$*.log

# SymbiYosys proofs and covers; a task that does not pass, or runs past five minutes, fails
FORMAL_TASKS := reassembly:kind reassembly:cover
FORMAL_TASKS += arb_rr:prove3 arb_rr:prove4 arb_rr:cover
FORMAL_TASKS += fe_arb:prove3 fe_arb:prove4 fe_arb:cover
FORMAL_TASKS += bqm_pick:prove3 bqm_pick:prove4 bqm_pick:fair5 bqm_pick:fair6 bqm_pick:prove8
FORMAL_TASKS += bqm_pick:cover
FORMAL_TASKS += cdc_fifo:cover

formal:
	@mkdir -p $(BUILD)/formal
	@for task in $(FORMAL_TASKS); do \
	    name=$${task%%:*}; mode=$${task##*:}; dir=$(BUILD)/formal/$${name}_$$mode; \
	    TMPDIR=/tmp timeout 300 $(SBY) -f -d $$dir dv/formal/$$name.sby $$mode > $$dir.log 2>&1; \
	    rc=$$?; grep -h 'summary: \(engine\|successful\|Elapsed clock\)\|DONE' $$dir.log; \
	    [ $$rc -eq 0 ] || { tail -20 $$dir.log; exit 1; }; \
	done

# Software register header against the RTL's localparams
reg-header:
	$(PYTHON) dv/scripts/check_reg_header.py

# Planted faults from dv/mutants/mutants.tsv, each on a copy of the tree
mutants:
	BUILD=$(abspath $(BUILD)) JOBS=$(JOBS) ROWS="$(ROWS)" PYTHON=$(PYTHON) dv/mutants/run.sh

unit: $(addprefix unit-,$(UNITS))

# Every unit and top-level test runs; a test named in dv/tests/known_issues.txt may fail
# without failing the target, and the summary line counts it as a known failure. The top-level
# tests start first, longest first by their order in dv/tests/top_tests.txt, so the long ones
# do not finish last.
TESTS = $(addprefix top-,$(TOP_TESTS)) $(addprefix unit-,$(UNITS)) model-test reg-header

test: build-top
	BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_tests.sh $(TESTS)

clean:
	rm -rf $(BUILD)

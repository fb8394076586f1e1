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
TOP_TESTS := $(shell sed -e 's/\#.*//' dv/tests/top_tests.txt 2>/dev/null | awk 'NF { print $$1 }')

# Generated C++ at -O1 and its start-up code at -O0. The Verilator runtime is built at -O3,
# because its assertion-control query, called for every assertion on every clock, only unrolls
# there (see the run time of the top-level tests in the verification plan).
OPT_LEVELS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O3
VFLAGS    := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -O2 -MAKEFLAGS "$(OPT_LEVELS)"
LINT_WAIVE := rtl/lint.vlt

# Layout build parameters, as -G options of Verilator and slang
LAYOUT_VG     := $(shell sed -e 's/\#.*//' syn/layout_params | awk 'NF == 2 { printf "-G%s=%s ", $$1, $$2 }')
LAYOUT_SG     := $(shell sed -e 's/\#.*//' syn/layout_params | awk 'NF == 2 { printf "-G %s=%s ", $$1, $$2 }')

# C++ compiler cache in the build folder, used when ccache is installed. A mutant copy inherits
# CCACHE_DIR from the main build, so it recompiles only the files its change touches. Unit
# testbenches are not grouped into larger files for the same reason.
export OBJCACHE ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
OBJCACHE  := $(OBJCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
VFLAGS    += --output-groups 0

.PHONY: all lint elab test unit mutants reg-header model formal regress clean

all: lint elab test

# Lint: full build and the layout configuration
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -f $(RTL_F) -f $(MODELS_F) --top-module icn_switch
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) rtl/lint_layout.vlt -f $(RTL_F) -f $(MODELS_F) \
	    --top-module icn_switch $(LAYOUT_VG)
	$(SLANG) -f $(RTL_F) -f $(MODELS_F) --top icn_switch
	$(SLANG) -f $(RTL_F) -f $(MODELS_F) --top icn_switch $(LAYOUT_SG)

# Elaboration: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab.log -c syn/elab.tcl

include dv/model/model.mk
include dv/tb/top.mk
include syn/synth.mk
include dv/coverage/coverage.mk

# Unit testbenches: dv/unit/NAME/files.f with top module tb_NAME. UNIT_SIZE=layout builds
# them in their own folder with the table sizes of the layout build, each given as a -G
# override when the testbench top declares a parameter of that name.
UNIT_SIZE ?= full
UNIT_DIR  := $(BUILD)/unit$(if $(filter layout,$(UNIT_SIZE)),-layout)
unit_g = $(if $(filter layout,$(UNIT_SIZE)),$(foreach g,$(LAYOUT_VG),$(if $(shell grep -lw \
    'parameter.*$(word 1,$(subst =, ,$(patsubst -G%,%,$(g))))' dv/unit/$(1)/tb_$(1).sv),$(g))))

build-unit-%:
	mkdir -p $(UNIT_DIR)/$*
	$(VERILATOR) $(VFLAGS) -f dv/unit/$*/files.f --top-module tb_$* $(call unit_g,$*) \
	    -Mdir $(UNIT_DIR)/$* -o tb_$* > $(UNIT_DIR)/$*/build.log 2>&1 \
	    || (tail -30 $(UNIT_DIR)/$*/build.log; exit 1)

unit-%: build-unit-%
	cd $(UNIT_DIR)/$* && ./tb_$* +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1; \
	    rc=$$?; tail -5 run.log; grep -q '^TEST PASSED' run.log && [ $$rc -eq 0 ]

# The clock-crossing FIFO started from X in Icarus, as RTL and as a netlist of Yosys's own gate
# cells, one run for each clock pair of its testbench. Flops with an enable become plain flops and
# multiplexers, because an enable flop's model holds its value on an unknown enable.
CDC_X_RTL   := rtl/common/icn_sync.v rtl/common/icn_reset_sync.v rtl/common/icn_cdc_fifo.v
CDC_X_CASES := 0 1 2 3 4 5 6 7 8 9 10 11
CDC_X_RUNS  := $(words $(CDC_X_CASES) $(CDC_X_CASES))
CDC_X_DIR   := $(BUILD)/unit/cdc_fifo_x

unit-cdc_fifo_x:
	mkdir -p $(CDC_X_DIR)
	$(YOSYS) -q -l $(CDC_X_DIR)/synth.log -p "read_verilog $(CDC_X_RTL); \
	    synth -top icn_cdc_fifo -flatten; dfflegalize -cell \$$_DFF_P_ x -cell \$$_DFF_PN0_ x; \
	    opt_clean; write_verilog -noattr -noexpr $(CDC_X_DIR)/net.v" > /dev/null
	$(IVERILOG) -g2012 -o $(CDC_X_DIR)/rtl.vvp -s tb_cdc_fifo_x dv/unit/cdc_fifo/tb_cdc_fifo_x.v \
	    $(CDC_X_RTL) > $(CDC_X_DIR)/build.log 2>&1 || (tail -20 $(CDC_X_DIR)/build.log; exit 1)
	$(IVERILOG) -g2012 -o $(CDC_X_DIR)/gate.vvp -s tb_cdc_fifo_x dv/unit/cdc_fifo/tb_cdc_fifo_x.v \
	    $(CDC_X_DIR)/net.v $$($(YOSYS)-config --datdir)/simcells.v >> $(CDC_X_DIR)/build.log 2>&1 \
	    || (tail -20 $(CDC_X_DIR)/build.log; exit 1)
	cd $(CDC_X_DIR) && for run in rtl gate; do for c in $(CDC_X_CASES); do \
	    echo "$$run:"; $(VVP) -n $$run.vvp +case=$$c; done; done > run.log 2>&1; \
	    passed=$$(grep -c '^TEST PASSED' run.log); grep '^\[' run.log | head -20; \
	    echo "$$passed of $(CDC_X_RUNS) runs passed from X"; [ $$passed -eq $(CDC_X_RUNS) ]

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

# SymbiYosys proofs and covers; a task that does not pass, or runs past its limit, fails. The
# limit is five minutes, and 30 for the FIFO's order proof. A task listed in
# dv/tests/known_issues.txt as formal-NAME:TASK may run out of time or end undecided without
# failing the target, but a counterexample or an error still fails it.
FORMAL_TASKS := reassembly:kind reassembly:cover
FORMAL_TASKS += bqm_own:prove bqm_own:bmc bqm_own:cover frer_recovery:prove frer_recovery:cover
FORMAL_TASKS += arb_rr:prove3 arb_rr:prove4 arb_rr:cover
FORMAL_TASKS += fe_arb:prove3 fe_arb:prove4 fe_arb:cover
FORMAL_TASKS += bqm_pick:prove3 bqm_pick:prove4 bqm_pick:fair5 bqm_pick:fair6 bqm_pick:prove8
FORMAL_TASKS += bqm_pick:cover
FORMAL_TASKS += bqm_rr:keep3 bqm_rr:keep4 bqm_rr:keep5 bqm_rr:keep6 bqm_rr:drop4 bqm_rr:drop6
FORMAL_TASKS += bqm_rr:cover
FORMAL_TASKS += cdc_fifo:cover cdc_fifo:prove cdc_fifo:episodes
FORMAL_LONG  := cdc_fifo:prove

formal:
	@mkdir -p $(BUILD)/formal
	@for task in $(FORMAL_TASKS); do \
	    name=$${task%%:*}; mode=$${task##*:}; dir=$(BUILD)/formal/$${name}_$$mode; \
	    limit=300; case " $(FORMAL_LONG) " in *" $$task "*) limit=1800;; esac; \
	    TMPDIR=/tmp timeout $$limit $(SBY) -f -d $$dir dv/formal/$$name.sby $$mode > $$dir.log 2>&1; \
	    rc=$$?; grep -h 'summary: \(engine\|successful\|Elapsed clock\)\|DONE' $$dir.log; \
	    [ $$rc -eq 0 ] && continue; tail -20 $$dir.log; \
	    status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $$dir.log | tail -1); \
	    [ $$rc -eq 124 ] && status="TIMEOUT after $$limit s"; \
	    case $$status in TIMEOUT*|UNKNOWN) ;; *) exit 1;; esac; \
	    dv/scripts/known_issue.sh formal-$$task || exit 1; \
	    echo "KNOWN formal-$$task ended $$status (listed known issue)"; \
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
TESTS = $(addprefix top-,$(TOP_TESTS)) $(addprefix unit-,$(UNITS)) unit-cdc_fifo_x model-test \
        reg-header

test: $(call TOP_BUILDS,$(TOP_TESTS))
	BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_tests.sh $(TESTS)

# Longer runs outside CI, each listed in the test plan with the reason it left make test
REGRESS = top-frer_replication_2 top-frer_replication_3 unit-frer-long

regress: $(call TOP_BUILDS,$(patsubst top-%,%,$(filter top-%,$(REGRESS))))
	BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_tests.sh $(REGRESS)

# The FRER unit test with 600 replication runs instead of 60, in a folder of its own so that its
# coverage data stays out of make coverage
unit-frer-long: build-unit-frer
	mkdir -p $(BUILD)/unit/frer/long
	cd $(BUILD)/unit/frer/long && ../tb_frer +verilator+rand+reset+2 +verilator+seed+1 +replication_runs=600 \
	    > run.log 2>&1; rc=$$?; tail -5 run.log; grep -q '^TEST PASSED' run.log && [ $$rc -eq 0 ]

clean:
	rm -rf $(BUILD)

# Inconnu-TSN build and test entry points

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)
PYTHON    ?= python3

RTL_F     := rtl/icn_switch.f
MODELS_F  := rtl/sim_models.f
SVA_F     := dv/sva/sva.f
UNITS     := $(notdir $(wildcard dv/unit/*))
TOP_TESTS := $(shell sed -e 's/#.*//' dv/tests/top_tests.txt 2>/dev/null)

VFLAGS    := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -O2 -CFLAGS -O1
LINT_WAIVE := rtl/lint.vlt

.PHONY: all lint elab test unit top mutants reg-header model clean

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

# Software register header against the RTL's localparams
reg-header:
	$(PYTHON) dv/scripts/check_reg_header.py

# Planted faults from dv/mutants/mutants.tsv, each on a copy of the tree
mutants:
	BUILD=$(abspath $(BUILD)) PYTHON=$(PYTHON) dv/mutants/run.sh

unit: $(addprefix unit-,$(UNITS))

# Every unit and top-level test runs; a test named in dv/tests/known_issues.txt may fail
# without failing the target, and the summary line counts it as a known failure.
TESTS = model-test reg-header $(addprefix unit-,$(UNITS)) $(addprefix top-,$(TOP_TESTS))

test:
	@mkdir -p $(BUILD); pass=0; fail=0; known=0; failed=""; \
	for t in $(TESTS); do \
	  if $(MAKE) --no-print-directory -s $$t > $(BUILD)/$$t.out 2>&1; then \
	    pass=$$((pass+1)); echo "PASS  $$t"; \
	  elif awk -v t="$$t" '$$1 == t { found = 1 } END { exit !found }' dv/tests/known_issues.txt; then \
	    known=$$((known+1)); echo "KNOWN $$t (listed known issue)"; tail -3 $(BUILD)/$$t.out; \
	  else \
	    fail=$$((fail+1)); failed="$$failed $$t"; echo "FAIL  $$t"; tail -15 $(BUILD)/$$t.out; \
	  fi; \
	done; \
	echo "$$pass passed, $$((fail+known)) failed"; \
	[ $$known -eq 0 ] || echo "$$known of the failures are listed known issues"; \
	[ $$fail -eq 0 ]

clean:
	rm -rf $(BUILD)

# Inconnu-TSN build and test entry points

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)

RTL_F     := rtl/icn_switch.f
SVA_F     := dv/sva/sva.f
UNITS     := $(notdir $(wildcard dv/unit/*))

VFLAGS    := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -O2 -CFLAGS -O1
LINT_WAIVE := -Wno-DECLFILENAME

.PHONY: all lint elab test unit top $(addprefix unit-,$(UNITS)) clean

all: lint elab test

# Lint: full build and the layout configuration
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -f $(RTL_F) --top-module icn_switch
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -f $(RTL_F) --top-module icn_switch -GNUM_SPUR=4 -GNUM_TRUNK=1
	$(SLANG) -f $(RTL_F) --top icn_switch
	$(SLANG) -f $(RTL_F) --top icn_switch -G NUM_SPUR=4 -G NUM_TRUNK=1

# Elaboration: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab.log -c syn/elab.tcl

# Unit testbenches: dv/unit/NAME/files.f with top module tb_NAME
unit-%:
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VFLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	    -Mdir $(BUILD)/unit/$* -o tb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
	    || (tail -30 $(BUILD)/unit/$*/build.log; exit 1)
	cd $(BUILD)/unit/$* && ./tb_$* +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1; \
	    rc=$$?; tail -5 run.log; grep -q '^TEST PASSED' run.log && [ $$rc -eq 0 ]

unit: $(addprefix unit-,$(UNITS))

test: unit top

clean:
	rm -rf $(BUILD)

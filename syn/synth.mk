# Synthesis, timing and layout through OpenROAD-flow-scripts

BUILD     ?= build
STA       ?= sta
IVERILOG  ?= iverilog
VVP       ?= vvp
SYN_CORES ?= $(shell nproc)

SYN_BUILD := $(abspath $(BUILD))/synth
PNR_BUILD := $(abspath $(BUILD))/pnr

# Each flow runs on its own copy of rtl/ and syn/, taken when the run starts.
define syn_snapshot
	rm -rf $(1)/src
	mkdir -p $(1)/src
	cp -r rtl syn $(1)/src/
endef

define syn_orfs
	cd $(1) && TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(1)/src/syn/config.mk WORK_HOME=$(1) \
	    ICN_CONFIG=$(2) NUM_CORES=$(SYN_CORES) $(3)
endef

.PHONY: synth synth-sta pnr gate flow-home

flow-home:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	    || (echo "FLOW_HOME must point to the OpenROAD-flow-scripts flow folder"; exit 1)

# Full-size synthesis, then static timing at the slow corner
define syn_sta
	cd $(SYN_BUILD) && ICN_NETLIST=results/asap7/icn_switch_full/base/1_2_yosys.v \
	    ICN_RTLIL=results/asap7/icn_switch_full/base/1_1_yosys_canonicalize.rtlil \
	    ICN_SDC=src/syn/constraint.sdc ICN_REPORTS=sta \
	    $(STA) -no_splash -exit src/syn/sta.tcl > sta.log 2>&1 \
	    || (tail -20 $(SYN_BUILD)/sta.log; exit 1)
	@cat $(SYN_BUILD)/sta/clock_slack.txt
endef

synth: flow-home
	$(call syn_snapshot,$(SYN_BUILD))
	$(call syn_orfs,$(SYN_BUILD),full,clean_synth synth)
	$(syn_sta)

synth-sta: flow-home
	$(syn_sta)

# Layout build (4 spurs, 1 trunk). It runs for many hours, so CI never starts it.
pnr: flow-home
	$(call syn_snapshot,$(PNR_BUILD))
	$(call syn_orfs,$(PNR_BUILD),layout,)
	$(call syn_orfs,$(PNR_BUILD),layout,elapsed)

# Gate-level reset check on the full-size netlist from make synth
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
             $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate: flow-home
	mkdir -p $(BUILD)/gate
	$(IVERILOG) -g2012 -o $(BUILD)/gate/tb_gate.vvp -s tb_gate \
	    dv/gate/tb_gate.v $(SYN_BUILD)/results/asap7/icn_switch_full/base/1_2_yosys.v \
	    rtl/macros/fakeram7_2048x39.v rtl/macros/fakeregfile_128x64.v $(GATE_CELLS) \
	    > $(BUILD)/gate/build.log 2>&1 || (tail -20 $(BUILD)/gate/build.log; exit 1)
	cd $(BUILD)/gate && $(VVP) -n tb_gate.vvp > run.log 2>&1; rc=$$?; \
	    tail -5 run.log; grep -q '^TEST PASSED' run.log && [ $$rc -eq 0 ]

# Synthesis, timing and layout through OpenROAD-flow-scripts

BUILD     ?= build
STA       ?= sta
IVERILOG  ?= iverilog
VVP       ?= vvp
SYN_CORES ?= $(shell nproc)

SYN_BUILD := $(abspath $(BUILD))/synth
PNR_BUILD := $(abspath $(BUILD))/pnr
SYNL_BUILD := $(abspath $(BUILD))/synth-layout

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

.PHONY: synth synth-sta synth-layout pnr gate flow-home

flow-home:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	    || (echo "FLOW_HOME must point to the OpenROAD-flow-scripts flow folder"; exit 1)

# Full-size synthesis, then static timing at the slow corner
define syn_sta
	cd $(SYN_BUILD) && ICN_NETLIST_IN=results/asap7/icn_switch_full/base/1_2_yosys.v \
	    ICN_NETLIST_OUT=flat.v TMPDIR=/tmp $(YOSYS) -q -l flatten.log -c src/syn/flatten.tcl \
	    > /dev/null || (tail -20 $(SYN_BUILD)/flatten.log; exit 1)
	cd $(SYN_BUILD) && ICN_NETLIST=flat.v \
	    ICN_RTLIL=results/asap7/icn_switch_full/base/1_1_yosys_canonicalize.rtlil \
	    ICN_SDC=src/syn/constraint.sdc ICN_REPORTS=sta \
	    $(STA) -no_splash -exit src/syn/sta.tcl > sta.log 2>&1 \
	    || (tail -20 $(SYN_BUILD)/sta.log; exit 1)
	@cat $(SYN_BUILD)/sta/clock_slack.txt $(SYN_BUILD)/sta/crossing_paths.txt
endef

synth: flow-home
	$(call syn_snapshot,$(SYN_BUILD))
	$(call syn_orfs,$(SYN_BUILD),full,clean_synth synth)
	$(syn_sta)

synth-sta: flow-home
	$(syn_sta)

# Layout of the layout build (4 spurs, 1 trunk), one unit at a time with the sizes of
# syn/layout_units. It runs for hours, so CI never starts it. PNR_UNITS selects units. The flow
# is not written for a parallel make, so each run gets a make of its own.
PNR_UNITS ?= $(shell awk '!/^\#/ && NF { print $$1 }' syn/layout_units)
PNR_JOBS  ?= 2
PNR_CORES ?= 4

# Detailed routing of a unit may take over 10 GB (18.9 GB for icn_ts, 13.6 GB for a scheduler),
# so two at once do not fit in 24 GB. Every unit runs up to global routing beside the
# others and then waits on a lock for detailed routing and the final reports.
PNR_LOCK  ?= $(PNR_BUILD)/route.lock

pnr_flow = TMPDIR=/tmp MAKEFLAGS= $(2) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(PNR_BUILD)/src/syn/config.mk WORK_HOME=$(PNR_BUILD)/$(1) ICN_UNIT=$(1) \
    NUM_CORES=$(PNR_CORES) $(3)

pnr: flow-home
	@test -n "$(strip $(PNR_UNITS))" || (echo "PNR_UNITS names no unit"; exit 1)
	$(call syn_snapshot,$(PNR_BUILD))
	rm -rf $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit))
	-$(MAKE) --no-print-directory -j$(PNR_JOBS) $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/flow.rc)
	python3 syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS) > $(PNR_BUILD)/summary.txt; \
	    rc=$$?; cat $(PNR_BUILD)/summary.txt; exit $$rc

$(PNR_BUILD)/%/flow.rc:
	@mkdir -p $(@D)
	@echo "layout of $* started"
	@cd $(@D) && { $(call pnr_flow,$*,,grt) && $(call pnr_flow,$*,flock $(PNR_LOCK)); } \
	    > flow.log 2>&1; echo $$? > flow.rc
	@echo "layout of $* ended with status $$(cat $@)"

# Layout build, synthesis only, for the gate-level check
synth-layout: flow-home
	$(call syn_snapshot,$(SYNL_BUILD))
	$(call syn_orfs,$(SYNL_BUILD),layout,clean_synth synth)

# Gate-level check of the netlist of make synth, or with GATE_CONFIG=layout of make synth-layout.
# Compile and run are each held to GATE_MEMORY (kB of address space), and the run to
# GATE_TIMEOUT seconds.
GATE_CONFIG  ?= full
GATE_MEMORY  ?= 8000000
GATE_TIMEOUT ?= 5400
GATE_BUILD   := $(abspath $(BUILD))/gate-$(GATE_CONFIG)
gate_netlist_full   = $(SYN_BUILD)/results/asap7/icn_switch_full/base/1_2_yosys.v
gate_netlist_layout = $(SYNL_BUILD)/results/asap7/icn_switch_layout/base/1_2_yosys.v
GATE_NETLIST ?= $(gate_netlist_$(GATE_CONFIG))
gate_params_layout  = $(foreach name,NUM_SPUR NUM_TRUNK,-P tb_gate.$(name)=$(shell \
                          awk '$$1 == "$(name)" { print $$2 }' syn/layout_params))

gate: flow-home
	GATE_CELL_DIR=$(FLOW_HOME)/platforms/asap7/verilog/stdcell GATE_MEMORY=$(GATE_MEMORY) \
	    GATE_TIMEOUT=$(GATE_TIMEOUT) IVERILOG=$(IVERILOG) VVP=$(VVP) \
	    dv/gate/run_icarus.sh $(GATE_BUILD) $(GATE_NETLIST) $(gate_params_$(GATE_CONFIG))

# Unit-level synthesis and timing, one unit at a time, outside CI
# Each unit is named with its instance in icn_switch. A port unit is taken from a trunk.
SYN_UNITS := \
    icn_sched=g_path[12].g_on.u_sched \
    icn_sched_cbs=g_path[12].g_on.u_sched.u_cbs \
    icn_sched_window=g_path[12].g_on.u_sched.u_gate.u_window \
    icn_frer_pipe=u_frer.u_pipe \
    icn_stream_id=u_hdr.u_stream_id \
    icn_qci_pipe=u_qci.u_pipe \
    icn_qci_gate=u_qci.u_gate \
    icn_mac_merge=g_trunk[0].g_on.u_port.u_merge \
    icn_bqm_qm=u_bqm.u_qm \
    icn_bqm_qm_issue=u_bqm.u_qm.u_issue \
    icn_fwd_fdb=u_fwd.u_fdb \
    icn_hdr=u_hdr \
    icn_fe=u_fe \
    icn_time=u_time
UNITS_ONLY    ?= $(foreach unit,$(SYN_UNITS),$(firstword $(subst =, ,$(unit))))
UNIT_JOBS     ?= 2
UNIT_TIMEOUT  ?= 600
UNITS_BUILD   := $(abspath $(BUILD))/synth-units

unit_path = $(word 2,$(subst =, ,$(filter $(1)=%,$(SYN_UNITS))))
unit_results = $(foreach unit,$(UNITS_ONLY),$(UNITS_BUILD)/$(unit)/result.txt)

.PHONY: synth-units synth-units-run

synth-units: flow-home
	$(call syn_snapshot,$(UNITS_BUILD))
	rm -f $(UNITS_BUILD)/*/result.txt
	ICN_UNIT_STEP=elab ICN_ROOT=$(UNITS_BUILD)/src ICN_UNIT_RTLIL=$(UNITS_BUILD)/elab.rtlil \
	    TMPDIR=/tmp $(YOSYS) -q -l $(UNITS_BUILD)/elab.log -c $(UNITS_BUILD)/src/syn/units.tcl \
	    > /dev/null || (tail -20 $(UNITS_BUILD)/elab.log; exit 1)
	-$(MAKE) --no-print-directory -j$(UNIT_JOBS) synth-units-run
	@printf '%-18s %8s %5s %7s %9s %3s  %s\n' unit "WNS (ps)" depth cells "area um2" RAM \
	    "worst path, start -> end" > $(UNITS_BUILD)/summary.txt
	@sed -s -n 1p $(unit_results) >> $(UNITS_BUILD)/summary.txt
	@printf '\nRegister to register\n%-18s %8s %5s  %s\n' unit "WNS (ps)" depth \
	    "worst path, start -> end" >> $(UNITS_BUILD)/summary.txt
	@sed -s -n 2p $(unit_results) >> $(UNITS_BUILD)/summary.txt
	@cat $(UNITS_BUILD)/summary.txt
	@awk '/^icn_/ && $$2 != "none" && !($$2 ~ /^-?[0-9.]+$$/ && $$2 >= 0) { bad = 1 } \
	    END { exit bad }' $(UNITS_BUILD)/summary.txt

synth-units-run: $(unit_results)

# A unit that fails or runs out of time still writes its line, and the line says so.
$(UNITS_BUILD)/%/result.txt:
	@mkdir -p $(@D)
	@cd $(@D) && export ICN_UNIT=$* ICN_UNIT_PATH='$(call unit_path,$*)' \
	    ICN_ROOT=$(UNITS_BUILD)/src ICN_UNIT_RTLIL=$(UNITS_BUILD)/elab.rtlil TMPDIR=/tmp; \
	    start=$$(date +%s); \
	    timeout $(UNIT_TIMEOUT) sh -c 'ICN_UNIT_STEP=synth $(YOSYS) -q -l synth.log \
	        -c $(UNITS_BUILD)/src/syn/units.tcl > /dev/null && ICN_UNIT_STEP=sta \
	        $(STA) -no_splash -exit $(UNITS_BUILD)/src/syn/units.tcl > sta.log 2>&1'; \
	    rc=$$?; \
	    if [ $$rc -eq 124 ]; then \
	        printf '%-18s not finished in $(UNIT_TIMEOUT) s\n' $* $* > result.txt; \
	    elif [ $$rc -ne 0 ] || [ ! -s result.txt ]; then \
	        printf '%-18s failed, see $(@D)\n' $* $* > result.txt; \
	    fi; \
	    echo "$* done in $$(( $$(date +%s) - start )) s"

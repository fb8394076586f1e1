# Top-level tests: tb_top is built at full size, with fewer ports, and at the layout
# configuration, then each test of dv/tests/top_tests.txt runs on seed 1 on the build its second
# column names, in its own folder, and its egress captures are decoded against the model's
# expectations.

TOP_DIR   = $(BUILD)/top
TOP_SMALL_DIR = $(BUILD)/top-small
TOP_LAYOUT_DIR = $(BUILD)/top-layout
TOP_SRC   = $(shell find rtl dv/tb dv/sva dv/model -type f \( -name '*.v' -o -name '*.sv' -o -name '*.svh' \
                -o -name '*.vh' -o -name '*.c' -o -name '*.h' -o -name '*.f' \))
TOP_FLAGS = --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
            --x-assign unique --x-initial unique -O2 -MAKEFLAGS "$(OPT_LEVELS)" --output-groups 0
TOP_TIMEOUT ?= 3600
TOP_RUN   = +seed=1 +verilator+rand+reset+2 +verilator+seed+1

# The cases test replays generated stimulus, one capture folder per case. Spur traffic runs at
# about 50 s of wall time per simulated ms, so only the short cases are replayed.
TOP_CASES = trap_ptp static_fdb full_bucket host_inject
comma := ,
empty :=
space := $(empty) $(empty)

top_prepare_cases = $(PYTHON) dv/tests/cases/gen_cases.py $(TOP_DIR)/cases/input > /dev/null && \
                    mkdir -p $(addprefix $(TOP_DIR)/cases/,$(TOP_CASES))
top_args_cases    = +cases=$(abspath $(TOP_DIR)/cases/input) +case_names=$(subst $(space),$(comma),$(strip $(TOP_CASES)))
top_check_cases   = $(addprefix $(TOP_DIR)/cases/,$(TOP_CASES))

.PHONY: build-top build-top-small build-top-layout top mm-loop

# The merge sublayer models of two link partners back to back, without the switch
$(TOP_DIR)/tb_mm_loop: $(TOP_SRC)
	mkdir -p $(TOP_DIR)/mm_loop
	$(VERILATOR) $(TOP_FLAGS) -f dv/tb/loop.f --top-module tb_mm_loop -Mdir $(TOP_DIR)/mm_loop/obj -o ../../tb_mm_loop \
	    > $(TOP_DIR)/mm_loop/build.log 2>&1 || (tail -30 $(TOP_DIR)/mm_loop/build.log; exit 1)

mm-loop: $(TOP_DIR)/tb_mm_loop
	cd $(TOP_DIR)/mm_loop && timeout 900 ../tb_mm_loop +verilator+seed+1 > run.log 2>&1; \
	    rc=$$?; tail -8 run.log; grep -q '^TEST PASSED' run.log && [ $$rc -eq 0 ]

$(TOP_DIR)/tb_top: $(TOP_SRC)
	mkdir -p $(TOP_DIR)
	$(VERILATOR) $(TOP_FLAGS) -f dv/tb/files.f --top-module tb_top -Mdir $(TOP_DIR)/obj -o ../tb_top \
	    > $(TOP_DIR)/build.log 2>&1 || (tail -30 $(TOP_DIR)/build.log; exit 1)

# The small build has spurs 0..3 and trunks 12 and 13, with every table at its full size, so
# each port and table runs the same RTL as at full size.
TOP_SMALL_SIZE = +define+TB_SPURS=4 +define+TB_TRUNKS=2

$(TOP_SMALL_DIR)/tb_top: $(TOP_SRC)
	mkdir -p $(TOP_SMALL_DIR)
	$(VERILATOR) $(TOP_FLAGS) $(TOP_SMALL_SIZE) -f dv/tb/files.f --top-module tb_top -Mdir $(TOP_SMALL_DIR)/obj \
	    -o ../tb_top > $(TOP_SMALL_DIR)/build.log 2>&1 || (tail -30 $(TOP_SMALL_DIR)/build.log; exit 1)

# The layout build has the ports and table sizes of syn/layout_params, as lint and synthesis
# see them, so the bound checkers also run at the smaller sizes. The port counts go to the
# testbench as defines and the table sizes to tb_top, which hands them to the switch.
TOP_LAYOUT_SIZE = $(shell sed -e 's/\#.*//' syn/layout_params | awk 'NF == 2 { \
                      if ($$1 == "NUM_SPUR") printf "+define+TB_SPURS=%s ", $$2; \
                      else if ($$1 == "NUM_TRUNK") printf "+define+TB_TRUNKS=%s ", $$2; \
                      else printf "-G%s=%s ", $$1, $$2 }')

$(TOP_LAYOUT_DIR)/tb_top: $(TOP_SRC) syn/layout_params
	mkdir -p $(TOP_LAYOUT_DIR)
	$(VERILATOR) $(TOP_FLAGS) $(TOP_LAYOUT_SIZE) -f dv/tb/files.f --top-module tb_top -Mdir $(TOP_LAYOUT_DIR)/obj \
	    -o ../tb_top > $(TOP_LAYOUT_DIR)/build.log 2>&1 || (tail -30 $(TOP_LAYOUT_DIR)/build.log; exit 1)

build-top: $(TOP_DIR)/tb_top

build-top-small: $(TOP_SMALL_DIR)/tb_top
	@true

build-top-layout: $(TOP_LAYOUT_DIR)/tb_top
	@true

# The build of each test, full unless the list names the small or the layout one
TOP_SMALL_TESTS := $(shell sed -e 's/\#.*//' dv/tests/top_tests.txt | awk '$$2 == "small" { print $$1 }')
TOP_LAYOUT_TESTS := $(shell sed -e 's/\#.*//' dv/tests/top_tests.txt | awk '$$2 == "layout" { print $$1 }')
TOP_OTHER_TESTS = $(TOP_SMALL_TESTS) $(TOP_LAYOUT_TESTS)
top_build = $(if $(filter $(1),$(TOP_SMALL_TESTS)),$(TOP_SMALL_DIR),$(if $(filter $(1),$(TOP_LAYOUT_TESTS)),$(TOP_LAYOUT_DIR),$(TOP_DIR)))
TOP_BUILDS = $(if $(filter-out $(TOP_OTHER_TESTS),$(1)),build-top) \
             $(if $(filter $(TOP_SMALL_TESTS),$(1)),build-top-small) \
             $(if $(filter $(TOP_LAYOUT_TESTS),$(1)),build-top-layout)

ifneq ($(TOP_SMALL_TESTS),)
$(addprefix build-top-,$(TOP_SMALL_TESTS)): build-top-small
	@true
endif

ifneq ($(TOP_LAYOUT_TESTS),)
$(addprefix build-top-,$(TOP_LAYOUT_TESTS)): build-top-layout
	@true
endif

build-top-%: build-top
	@true

# A test passes when it prints TEST PASSED, exits 0 within the time limit and its captures
# match the expectations file.
top-%: build-top-%
	rm -rf $(TOP_DIR)/$* && mkdir -p $(TOP_DIR)/$*
	$(top_prepare_$*)
	cd $(TOP_DIR)/$* && timeout $(TOP_TIMEOUT) $(abspath $(call top_build,$*))/tb_top +test=$* $(TOP_RUN) $(top_args_$*) \
	    > run.log 2>&1; \
	    rc=$$?; grep -h '^latency_\|^blocking_\|^timestamp_\|^frer_\|^cbs_\|^TEST' run.log; \
	    if [ $$rc -eq 124 ]; then echo "TEST FAILED: wall-clock time-out"; exit 1; fi; \
	    grep -q '^TEST PASSED' run.log && [ $$rc -eq 0 ] || { tail -20 run.log; exit 1; }
	rc=0; for dir in $(or $(top_check_$*),$(TOP_DIR)/$*); do \
	    $(PYTHON) dv/scripts/check_egress.py $$dir/expect.tsv $$dir || rc=1; \
	    $(PYTHON) dv/tb/check_mpackets.py $$dir || rc=1; done; exit $$rc

top: $(addprefix top-,$(TOP_TESTS))

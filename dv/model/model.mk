# Reference model self-test, included from the top Makefile

MODEL_DIR    := dv/model
MODEL_SRC    := $(MODEL_DIR)/icn_model.c $(MODEL_DIR)/icn_pcap.c
MODEL_CFLAGS := -O2 -Wall -Wextra -Werror

# Files a Verilator testbench adds, with -CFLAGS -I$(abspath $(MODEL_DIR)) -LDFLAGS -lz
MODEL_SV     := $(MODEL_DIR)/icn_model_pkg.sv
MODEL_DPI    := $(MODEL_SRC) $(MODEL_DIR)/icn_model_dpi.c

.PHONY: model-test

model-test:
	mkdir -p $(BUILD)/model
	gcc $(MODEL_CFLAGS) -o $(BUILD)/model/test_model $(MODEL_DIR)/test_model.c $(MODEL_SRC) -lz
	$(BUILD)/model/test_model > $(BUILD)/model/test_model.log 2>&1; \
	    rc=$$?; grep -v '^icn_model:' $(BUILD)/model/test_model.log; exit $$rc

# Tooling smoke: every case through the generator, the model alone and the tshark check
MODEL_CASES := $(basename $(notdir $(wildcard dv/tests/cases/*.toml)))

.PHONY: model-replay

model-replay:
	mkdir -p $(BUILD)/model/cases $(BUILD)/model/replay
	$(PYTHON) dv/tests/cases/gen_cases.py $(BUILD)/model/cases > /dev/null
	gcc $(MODEL_CFLAGS) -o $(BUILD)/model/case_replay $(MODEL_DIR)/case_replay.c $(MODEL_SRC) -lz
	set -e; for c in $(MODEL_CASES); do \
	    mkdir -p $(BUILD)/model/replay/$$c; \
	    $(BUILD)/model/case_replay $(BUILD)/model/cases/$$c $(BUILD)/model/replay/$$c \
	        > $(BUILD)/model/replay/$$c.log 2>&1 || { tail -20 $(BUILD)/model/replay/$$c.log; exit 1; }; \
	    python3 dv/scripts/check_egress.py $(BUILD)/model/replay/$$c/expect.tsv \
	        $(BUILD)/model/replay/$$c; \
	done

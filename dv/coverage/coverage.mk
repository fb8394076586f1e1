# Coverage of the RTL from the runs of make test

COVERAGE_FLAGS ?= --coverage-line --coverage-user dv/coverage/coverage.vlt
VFLAGS    += $(COVERAGE_FLAGS)

# tb_top counts the cover properties, and lines only where no unit testbench does
TOP_COVERAGE_FLAGS ?= --coverage-line --coverage-user dv/coverage/coverage_top.vlt
TOP_FLAGS += $(TOP_COVERAGE_FLAGS)

.PHONY: coverage

# The tests run only when no run has left its coverage data, and their verdict is make test's
coverage:
	$(if $(wildcard $(BUILD)/unit/*/coverage.dat $(BUILD)/top/*/coverage.dat),,-$(MAKE) test)
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD)

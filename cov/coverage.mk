# Line and branch coverage of the RTL with Verilator, over the unit and top-level tests

BUILD ?= build
JOBS ?= $(shell nproc)
COV_BUILD ?= $(BUILD)/cov

.PHONY: coverage

coverage:
	@command -v verilator > /dev/null && command -v verilator_coverage > /dev/null || \
	  { echo "coverage: verilator or verilator_coverage missing"; exit 1; }
	python3 scripts/coverage.py --jobs $(JOBS) --build $(COV_BUILD)

# Line and branch coverage of the RTL over the simulations of make test
COVERAGE_BUILD ?= build/coverage
# Extra Verilator options for the test builds, set by the coverage run and empty otherwise
VRX_COVERAGE_FLAGS ?=

.PHONY: coverage
coverage:
	python3 dv/coverage/run_coverage.py --build $(COVERAGE_BUILD)

# Top-level testbench targets

PYTHON ?= python3
# TOP_BUILD moves the build folder of these targets alone. test-evm and
# test-frac read VRX_TB_BUILD as well and run beside test-top in make test.
TOP_BUILD ?=
TOP_ENV := $(if $(TOP_BUILD),VRX_TB_BUILD=$(TOP_BUILD))
# TOP_FLAGS passes options such as --no-build to run_top.py
TOP_FLAGS ?=

.PHONY: test-top test-top-full test-top-one

test-top:
	$(TOP_ENV) $(PYTHON) dv/tb/run_top.py $(TOP_FLAGS)

test-top-full:
	$(TOP_ENV) $(PYTHON) dv/tb/run_top.py --full

test-top-one:
	@test -n "$(CASE)" || { echo "usage: make test-top-one CASE=<name>"; exit 2; }
	$(TOP_ENV) $(PYTHON) dv/tb/run_top.py --case $(CASE)

# Top-level testbench targets

PYTHON ?= python3

.PHONY: test-top test-top-full test-top-one

test-top:
	$(PYTHON) dv/tb/run_top.py

test-top-full:
	$(PYTHON) dv/tb/run_top.py --full

test-top-one:
	@test -n "$(CASE)" || { echo "usage: make test-top-one CASE=<name>"; exit 2; }
	$(PYTHON) dv/tb/run_top.py --case $(CASE)

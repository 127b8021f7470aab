# Fractional offset targets on the RTL: a reduced run in make test, the full statistics outside

FRAC_JOBS ?=
FRAC_FLAGS := $(if $(FRAC_JOBS),--jobs $(FRAC_JOBS))

.PHONY: test-frac frac-full

test-frac:
	python3 dv/frac/run_frac.py $(FRAC_FLAGS)

frac-full:
	python3 dv/frac/run_frac.py --full $(FRAC_FLAGS)

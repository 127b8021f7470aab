# Valetudinary-RX: make lint elab test
SHELL := /bin/bash
.DEFAULT_GOAL := all

# Shipped builds as NUM_CHANNELS:MAX_SF
BUILDS := 8:12 1:8
RTL_LIST := rtl/vrx.f
RTL_FILES := $(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' $(RTL_LIST))

TEST_FRAGMENTS := $(sort $(wildcard dv/*/*.mk))
include $(TEST_FRAGMENTS)
TEST_TARGETS := $(sort $(shell sed -n 's/^\(test-[a-z]*\):.*/\1/p' $(TEST_FRAGMENTS)))

.PHONY: all lint elab test clean

all: lint elab test

# Every rtl/*.v must appear in the file list exactly once
lint:
	@mkdir -p build/lint
	@listed=$$(printf '%s\n' $(RTL_FILES) | sort); present=$$(ls rtl/*.v | sort); \
	  [ "$$listed" = "$$present" ] && [ -z "$$(printf '%s\n' $(RTL_FILES) | sort | uniq -d)" ] \
	  || { echo "lint: $(RTL_LIST) does not list every rtl/*.v once"; \
	       diff <(echo "$$listed") <(echo "$$present"); exit 1; }
	@set -e; for build in $(BUILDS); do \
	  channels=$${build%:*}; sf=$${build#*:}; \
	  echo "lint: NUM_CHANNELS=$$channels MAX_SF=$$sf"; \
	  verilator --lint-only -Wall -Wno-fatal -f $(RTL_LIST) rtl/vrx_lint.vlt --top-module vrx_top \
	    -GNUM_CHANNELS=$$channels -GMAX_SF=$$sf > build/lint/verilator_$$channels.log 2>&1 \
	    || { cat build/lint/verilator_$$channels.log; exit 1; }; \
	  if grep -q '%Warning\|%Error' build/lint/verilator_$$channels.log; then \
	    grep -A3 '%Warning\|%Error' build/lint/verilator_$$channels.log; exit 1; fi; \
	  slang -q --std 1364-2005 -Werror -f $(RTL_LIST) --top vrx_top \
	    -G NUM_CHANNELS=$$channels -G MAX_SF=$$sf; \
	done

elab:
	@mkdir -p build/elab
	@set -e; for build in $(BUILDS); do \
	  channels=$${build%:*}; sf=$${build#*:}; \
	  echo "elab: NUM_CHANNELS=$$channels MAX_SF=$$sf"; \
	  yosys -q -l build/elab/elab_$$channels.log \
	    -p "read_slang --std 1364-2005 -f $(RTL_LIST) --top vrx_top \
	        -G NUM_CHANNELS=$$channels -G MAX_SF=$$sf; script syn/elab.ys" > /dev/null \
	    || { grep -m 20 'ERROR\|Warning' build/elab/elab_$$channels.log; exit 1; }; \
	done

# Synthesis with the asap7 flow and slow-corner timing of the default build
.PHONY: synth
synth:
	@python3 syn/synth.py

# Each test target runs on its own, so one failure does not hide the others.
# The top-level testbench is built once, for test-top, test-frac and test-evm,
# and the top-level cases take longest, so they start first. The unit tests run
# UNIT_JOBS at a time beside them, each into its own log, printed in order.
TOP_SHARED := VRX_TB_BUILD=$(CURDIR)/build/tb
UNIT_JOBS ?= 4
UNIT_TARGETS = $(filter-out test-top,$(TEST_TARGETS))

test:
	@[ -n "$(TEST_TARGETS)" ] || { echo "test: no test targets found"; echo "0 passed, 1 failed"; exit 1; }
	@mkdir -p build/test-logs && rm -f build/test-logs/*
	@echo "=== top-level build"; \
	$(TOP_SHARED) python3 dv/tb/run_top.py --build-only > build/top-build.log 2>&1 || cat build/top-build.log
	@top=$(filter test-top,$(TEST_TARGETS)); \
	if [ -n "$$top" ]; then { $(MAKE) --no-print-directory test-top TOP_BUILD=$(CURDIR)/build/tb \
	  TOP_FLAGS=--no-build > build/test-logs/test-top.log 2>&1; \
	  echo $$? > build/test-logs/test-top.rc; } & fi; \
	printf '%s\n' $(UNIT_TARGETS) | xargs -P $(UNIT_JOBS) -I '{}' sh -c \
	  '$(TOP_SHARED) $(MAKE) --no-print-directory {} FRAC_FLAGS=--no-build \
	     EVM_FLAGS="--no-build --jobs 2" > build/test-logs/{}.log 2>&1; echo $$? > build/test-logs/{}.rc'; \
	wait; \
	passed=0; failed=0; names=""; \
	for target in $(UNIT_TARGETS) $$top; do \
	  echo "=== $$target"; cat build/test-logs/$$target.log; \
	  if [ "$$(cat build/test-logs/$$target.rc 2>/dev/null)" = 0 ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); names="$$names $$target"; fi; \
	done; \
	[ -z "$$names" ] || echo "failed:$$names"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Mutant table, each fault applied to a copy of the tree and run against its test
.PHONY: mutants
mutants:
	@python3 dv/mutants/run_mutants.py

clean:
	rm -rf build

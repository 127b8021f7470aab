# Valetudinary-RX: make lint elab test formal coverage mutants
SHELL := /bin/bash
.DEFAULT_GOAL := all

# Shipped builds as NUM_CHANNELS:MAX_SF
BUILDS := 8:12 1:8
RTL_LIST := rtl/vrx.f
RTL_FILES := $(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' $(RTL_LIST))

# Build root of the test targets. When coverage is among the goals, make test
# builds every testbench with the coverage options into a folder of its own, and
# coverage reports on the data of those simulations.
COVERAGE_RUN := $(filter coverage,$(MAKECMDGOALS))
BUILD_ROOT ?= $(if $(COVERAGE_RUN),build/coverage,build)

# Compile jobs of one Verilator build. The test and mutant runners lower it,
# because they run many builds at once and each compiler takes about 0.5 GB.
VRX_BUILD_JOBS ?= 4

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
	@echo "lint: NUM_CHANNELS=7 MAX_SF=9 must stop at elaboration"
	@if slang -q --std 1364-2005 -Werror -f $(RTL_LIST) --top vrx_top \
	    -G NUM_CHANNELS=7 -G MAX_SF=9 > build/lint/slang_out_of_range.log 2>&1; then \
	  echo "lint: a build outside the range of the chain bounds elaborated"; exit 1; fi; \
	grep -q 'outside the range of the chain bounds' build/lint/slang_out_of_range.log \
	  || { cat build/lint/slang_out_of_range.log; exit 1; }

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

# The test targets run side by side, at most TEST_JOBS simulations at once, each
# into its own log, which is printed in order. The top-level testbench is built
# once, for test-top, test-frac and test-evm.
TEST_JOBS ?= $(shell nproc)
TEST_LOGS := $(BUILD_ROOT)/test-logs

.PHONY: test-run
test-run:
	@[ -n "$(TEST_TARGETS)" ] || { echo "test: no test targets found"; exit 1; }
	@python3 dv/tests/run_tests.py --build $(BUILD_ROOT) --jobs $(TEST_JOBS) \
	  --coverage-flags "$(VRX_COVERAGE_FLAGS)" $(TEST_TARGETS)

test: test-run
	@passed=0; failed=0; names=""; \
	for target in $(TEST_TARGETS); do \
	  echo "=== $$target"; cat $(TEST_LOGS)/$$target.log 2>/dev/null; \
	  if [ "$$(cat $(TEST_LOGS)/$$target.rc 2>/dev/null)" = 0 ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); names="$$names $$target"; fi; \
	done; \
	cat $(TEST_LOGS)/times.txt; \
	[ -z "$$names" ] || echo "failed:$$names"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Layout, unit by unit at the small build, and the gate-level checks. The whole
# block is too large for one layout on this machine. The datapaths are the same
# at every size, but the channel selects and the address counters of the full
# block are longer than here and are timed only by make synth. make pnr runs
# the layouts one after another on PNR_CORES cores (all by default) and then the
# gate-level checks. A detailed route takes up to 12 GB on four cores (9.5 GB
# in vrx_regs), so two at once do not fit on a 24 GB machine. The flow's own
# make runs without our job server, because its steps are not safe to run in
# parallel. See syn/layout.rst.
PNR_UNITS := vrx_sync vrx_ofdm vrx_peak vrx_fft vrx_regs vrx_ingest vrx_sched
PNR_PARAMS := NUM_CHANNELS 1 MAX_SF 8
PNR_CORES ?= $(shell nproc)
pnr_flow = MAKEFLAGS= TMPDIR=/tmp nice -n 10 make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/pnr/$(1) DESIGN_NAME=$(1) \
  VERILOG_TOP_PARAMS="$(PNR_PARAMS)" NUM_CORES=$(PNR_CORES)

.PHONY: pnr gate-synth gate-reset gate-test
pnr:
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit; done
	@status=0; \
	$(MAKE) --no-print-directory gate-reset || status=1; \
	$(MAKE) --no-print-directory gate-test || status=1; \
	python3 syn/pnr_report.py $(PNR_UNITS) || status=1; \
	exit $$status

# A failed step leaves a nonzero flow.rc, which the report script fails on, so
# reports left from an earlier run never pass a unit
pnr-%:
	@[ -n "$(FLOW_HOME)" ] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p build/pnr/$* && rm -f build/pnr/$*/flow.rc && echo "pnr: $* in build/pnr/$*/flow.log"
	@-cd build/pnr/$* && $(call pnr_flow,$*) > flow.log 2>&1 \
	  && $(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=vrx_timing >> flow.log 2>&1; \
	  echo $$? > flow.rc

gate-synth:
	@[ -n "$(FLOW_HOME)" ] || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@mkdir -p build/pnr/vrx_top && cd build/pnr/vrx_top && $(call pnr_flow,vrx_top) synth > synth.log 2>&1 \
	  || { tail -n 20 synth.log; exit 1; }

gate-reset: gate-synth
	@python3 dv/gate/run_gate.py reset

gate-test: gate-synth
	@python3 dv/gate/run_gate.py top

# Mutant table, each fault applied to a copy of the tree and run against its test
.PHONY: mutants
mutants:
	@python3 dv/mutants/run_mutants.py

clean:
	rm -rf build

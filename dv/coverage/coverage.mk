# Line, branch and cover point coverage of the RTL over the simulations of make test
COVERAGE_OPTIONS := --coverage-line --coverage-user $(CURDIR)/dv/coverage/coverage.vlt \
  -CFLAGS -DVL_USER_FINISH $(CURDIR)/dv/coverage/coverage_file.cpp
# Extra Verilator options of every test build, the coverage options in a coverage run and empty otherwise
VRX_COVERAGE_FLAGS ?= $(if $(COVERAGE_RUN),$(COVERAGE_OPTIONS))

# A unit build is remade when these options change, and in a coverage run when
# the coverage hooks change
BUILD_OPTIONS := $(BUILD_ROOT)/build-options.txt
$(shell mkdir -p $(BUILD_ROOT) && { echo '$(VRX_COVERAGE_FLAGS)' | cmp -s - $(BUILD_OPTIONS) \
  || echo '$(VRX_COVERAGE_FLAGS)' > $(BUILD_OPTIONS); })
COVERAGE_DEPS := $(BUILD_OPTIONS) $(if $(strip $(VRX_COVERAGE_FLAGS)),dv/coverage/coverage.vlt \
  dv/coverage/coverage_file.cpp)

# After make test in the same make run, coverage only merges and reports. Alone,
# it runs the tests first.
.PHONY: coverage
coverage: test-run
	@python3 dv/coverage/run_coverage.py --build $(BUILD_ROOT)

# vrx_mult unit test
MULT_DIR := $(BUILD_ROOT)/mult
MULT_TB := dv/mult/tb_mult_lane.sv dv/mult/tb_mult.sv
MULT_SIM := $(MULT_DIR)/obj/sim

$(MULT_SIM): rtl/vrx_mult.v $(MULT_TB) $(COVERAGE_DEPS)
	@mkdir -p $(MULT_DIR)
	verilator --binary --timing --assert -j $(VRX_BUILD_JOBS) -Wall -Wno-fatal --top-module tb_mult \
	  --Mdir $(MULT_DIR)/obj -o sim $(VRX_COVERAGE_FLAGS) rtl/vrx_mult.v $(MULT_TB) > $(MULT_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(MULT_DIR)/build.log; exit 1; }

.PHONY: test-mult
test-mult: $(MULT_SIM)
	@$(MULT_SIM) +verilator+seed+5 > $(MULT_DIR)/sim.log 2>&1; \
	  grep -m 10 -E 'ERROR|%Error|Assertion' $(MULT_DIR)/sim.log; \
	  grep -E '^mult:|^TEST' $(MULT_DIR)/sim.log; \
	  grep -q '^TEST PASSED mult' $(MULT_DIR)/sim.log

# Unit test of vrx_sched: make -f dv/sched/sched.mk test-sched
SCHED_BUILD ?= $(or $(BUILD_ROOT),build)/sched
VERILATOR ?= verilator

SCHED_RTL := rtl/vrx_sched.v rtl/vrx_sched_pair.v rtl/vrx_sched_slot.v rtl/vrx_sched_edf.v
SCHED_DV := dv/sva/vrx_sched_sva.sv dv/sva/vrx_sched_bind.sv dv/sva/vrx_sched_abort_sva.sv \
  dv/sva/vrx_sched_abort_bind.sv dv/sva/vrx_cover_sched.sv dv/sched/tb_sched.sv

.PHONY: test-sched

$(SCHED_BUILD)/Vtb_sched: $(SCHED_RTL) $(SCHED_DV) dv/sched/sched_tests.svh rtl/vrx_defs.vh $(COVERAGE_DEPS)
	@mkdir -p $(SCHED_BUILD)
	$(VERILATOR) --binary -j $(VRX_BUILD_JOBS) --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -Irtl -Idv/sched --top-module tb_sched -CFLAGS -O0 \
	  --Mdir $(SCHED_BUILD) -o Vtb_sched $(VRX_COVERAGE_FLAGS) $(SCHED_RTL) $(SCHED_DV)

test-sched: $(SCHED_BUILD)/Vtb_sched
	$(SCHED_BUILD)/Vtb_sched

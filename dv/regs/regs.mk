# Register file and output path unit test, on three builds
REGS_DIR := $(BUILD_ROOT)/regs
REGS_CONFIGS := 8:12 1:8 3:9
REGS_RTL := rtl/vrx_ram_1r1w.v rtl/vrx_fifo.v rtl/vrx_out_merge.v rtl/vrx_regs_counter.v \
	rtl/vrx_regs_channel.v rtl/vrx_regs.v
REGS_SVA := dv/sva/vrx_regs_sva.sv dv/sva/vrx_out_merge_sva.sv dv/sva/vrx_fifo_sva.sv \
	dv/sva/vrx_regs_bind.sv dv/sva/vrx_cover_regs.sv

$(REGS_DIR)/vrx_regs_map.svh: sw/vrx_regs.h dv/regs/gen_regs_map.py
	@mkdir -p $(REGS_DIR)
	python3 dv/regs/gen_regs_map.py sw/vrx_regs.h $@

.PHONY: test-regs
test-regs: $(REGS_DIR)/vrx_regs_map.svh
	@set -e; for config in $(REGS_CONFIGS); do \
	  channels=$${config%:*}; sf=$${config#*:}; dir=$(REGS_DIR)/c$${channels}_sf$${sf}; \
	  echo "test-regs: NUM_CHANNELS=$$channels MAX_SF=$$sf"; \
	  verilator --binary --timing --assert --timescale 1ns/1ps -j $(VRX_BUILD_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial unique \
	    -Irtl -I$(REGS_DIR) --top-module tb_vrx_regs \
	    -GNUM_CHANNELS=$$channels -GMAX_SF=$$sf --Mdir $$dir -o sim $(VRX_COVERAGE_FLAGS) \
	    $(REGS_RTL) $(REGS_SVA) dv/regs/tb_vrx_regs.sv > $$dir.build.log 2>&1 \
	    || { tail -n 30 $$dir.build.log; exit 1; }; \
	  $$dir/sim +verilator+rand+reset+2 +verilator+seed+$$channels > $$dir.log 2>&1 || { tail -n 30 $$dir.log; exit 1; }; \
	  grep -q '^PASSED' $$dir.log || { tail -n 30 $$dir.log; exit 1; }; \
	  grep -E '^(header|reset|unmapped|coverage|stream)' $$dir.log; \
	done

# FFT engine unit test
FFT_DIR := $(BUILD_ROOT)/fft
FFT_RTL := rtl/vrx_mult.v rtl/vrx_ram_sp.v rtl/vrx_sin_table.v rtl/vrx_fft_trig.v \
	rtl/vrx_fft_gen.v rtl/vrx_fft_path.v rtl/vrx_fft.v
FFT_SVA := dv/sva/vrx_fft_sva.sv dv/sva/vrx_fft_bind.sv dv/sva/vrx_cover_fft.sv
FFT_TB := dv/fft/tb_fft.sv
FFT_SIM := $(FFT_DIR)/obj/sim

$(FFT_SIM): $(FFT_RTL) $(FFT_SVA) $(FFT_TB) rtl/vrx_defs.vh $(COVERAGE_DEPS)
	@mkdir -p $(FFT_DIR)
	verilator --binary --timing --assert -j $(VRX_BUILD_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -Irtl --top-module tb_fft --x-assign unique --x-initial unique --Mdir $(FFT_DIR)/obj -o sim $(VRX_COVERAGE_FLAGS) \
	  $(FFT_RTL) $(FFT_SVA) $(FFT_TB) > $(FFT_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(FFT_DIR)/build.log; exit 1; }

# The committed table must match its generator
.PHONY: check-sin-table
check-sin-table:
	@mkdir -p $(FFT_DIR)
	@python3 scripts/gen_sin_table.py $(FFT_DIR)/vrx_sin_table.v
	@cmp -s $(FFT_DIR)/vrx_sin_table.v rtl/vrx_sin_table.v \
	  || { echo "rtl/vrx_sin_table.v differs from scripts/gen_sin_table.py"; exit 1; }

# $(1) case set
define fft_run
	@mkdir -p $(FFT_DIR)/$(1)
	@python3 dv/fft/fft_cases.py gen --set $(1) --out $(FFT_DIR)/$(1) > /dev/null
	@rm -f $(FFT_DIR)/$(1)/results.txt
	@$(FFT_SIM) +verilator+rand+reset+2 +verilator+seed+7 +jobs=$(FFT_DIR)/$(1)/jobs.txt +results=$(FFT_DIR)/$(1)/results.txt \
	  > $(FFT_DIR)/$(1)/sim.log 2>&1 \
	  || { echo "simulation failed:"; grep -m 20 -E 'ERROR|Error|Assertion|fatal' $(FFT_DIR)/$(1)/sim.log; true; }
	@python3 dv/fft/fft_cases.py check --dir $(FFT_DIR)/$(1) > $(FFT_DIR)/$(1)/report.txt; \
	  status=$$?; grep -E '^FAIL' $(FFT_DIR)/$(1)/report.txt; tail -n 1 $(FFT_DIR)/$(1)/report.txt; \
	  exit $$status
endef

.PHONY: test-fft test-fft-full lint-fft
test-fft: $(FFT_SIM) check-sin-table
	$(call fft_run,fast)

test-fft-full: $(FFT_SIM) check-sin-table
	$(call fft_run,full)

lint-fft:
	verilator --lint-only -Wall -Irtl --top-module vrx_fft $(FFT_RTL)
	slang -q -Irtl --top vrx_fft $(FFT_RTL)

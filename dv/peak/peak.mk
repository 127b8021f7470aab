# Peak unit test
PEAK_BUILD ?= $(BUILD_ROOT)/peak
PEAK_RTL := rtl/vrx_mult.v rtl/vrx_peak_frac.v rtl/vrx_peak_early.v rtl/vrx_peak_centroid.v \
  rtl/vrx_peak_path.v rtl/vrx_peak_fives.v rtl/vrx_peak_group.v rtl/vrx_peak.v
PEAK_DV := dv/sva/vrx_peak_sva.sv dv/sva/vrx_peak_bind.sv dv/sva/vrx_cover_peak.sv dv/peak/tb_peak.sv
PEAK_WINDOWS := $(PEAK_BUILD)/early_windows.txt

$(PEAK_BUILD)/Vtb_peak: $(PEAK_RTL) $(PEAK_DV) rtl/vrx_defs.vh $(COVERAGE_DEPS)
	@mkdir -p $(PEAK_BUILD)
	verilator --binary --timing --assert -j $(VRX_BUILD_JOBS) -Wno-fatal -Wno-lint -Wno-style -Irtl \
	  --top-module tb_peak --x-assign unique --x-initial unique \
	  --Mdir $(PEAK_BUILD) -o Vtb_peak $(VRX_COVERAGE_FLAGS) $(PEAK_RTL) $(PEAK_DV) > $(PEAK_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(PEAK_BUILD)/build.log; exit 1; }

# Fine down windows of single and two-path packets from the model, corners and leading windows
$(PEAK_WINDOWS): dv/peak/gen_peak.py $(wildcard dv/model/*.py)
	@mkdir -p $(PEAK_BUILD)
	@python3 dv/peak/gen_peak.py $@.part && mv $@.part $@

# A failed assertion would stop the simulation at once, so the error limit is raised to
# let the testbench finish and print its own errors. check_peak.py then fails the target on
# any error or failed assertion that dv/peak/known_failures.txt does not list.
.PHONY: test-peak
test-peak: $(PEAK_BUILD)/Vtb_peak $(PEAK_WINDOWS)
	@$(PEAK_BUILD)/Vtb_peak +verilator+rand+reset+2 +verilator+seed+11 +verilator+error+limit+100000 \
	  +early_windows=$(PEAK_WINDOWS) > $(PEAK_BUILD)/sim.log 2>&1; \
	  status=$$?; grep '^peak:' $(PEAK_BUILD)/sim.log; \
	  python3 dv/peak/check_peak.py $(PEAK_BUILD)/sim.log $$status

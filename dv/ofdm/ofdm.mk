# vrx_ofdm, vrx_recip and vrx_cordic unit tests, run from the repository root
OFDM_BUILD := $(BUILD_ROOT)/ofdm
OFDM_RTL := rtl/vrx_mult.v rtl/vrx_ram_sp.v rtl/vrx_recip.v rtl/vrx_cordic.v rtl/vrx_ofdm_recip.v \
    rtl/vrx_ofdm_track.v rtl/vrx_ofdm_estimate.v rtl/vrx_ofdm_products.v rtl/vrx_ofdm_llr.v rtl/vrx_ofdm.v
OFDM_SVA := dv/sva/vrx_ofdm_sva.sv dv/sva/vrx_ofdm_bind.sv dv/sva/vrx_cover_ofdm.sv
OFDM_VFLAGS := --binary -j $(VRX_BUILD_JOBS) --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal -Irtl --x-assign unique --x-initial unique \
    $(VRX_COVERAGE_FLAGS)
# Cases that fail for a reason written beside them; they still count as failed
OFDM_KNOWN := dv/ofdm/known_failures.txt

$(OFDM_BUILD)/obj_ofdm/tb_ofdm: $(OFDM_RTL) $(OFDM_SVA) dv/ofdm/tb_ofdm.sv rtl/vrx_defs.vh $(COVERAGE_DEPS)
	@mkdir -p $(OFDM_BUILD)
	verilator $(OFDM_VFLAGS) --top-module tb_ofdm --Mdir $(OFDM_BUILD)/obj_ofdm -o tb_ofdm \
	    $(OFDM_RTL) $(OFDM_SVA) dv/ofdm/tb_ofdm.sv > $(OFDM_BUILD)/build_ofdm.log 2>&1 || \
	    (cat $(OFDM_BUILD)/build_ofdm.log; exit 1)

$(OFDM_BUILD)/obj_recip/tb_recip: rtl/vrx_recip.v dv/ofdm/tb_recip.sv $(COVERAGE_DEPS)
	@mkdir -p $(OFDM_BUILD)
	verilator $(OFDM_VFLAGS) --top-module tb_recip --Mdir $(OFDM_BUILD)/obj_recip -o tb_recip \
	    rtl/vrx_recip.v dv/ofdm/tb_recip.sv > $(OFDM_BUILD)/build_recip.log 2>&1 || \
	    (cat $(OFDM_BUILD)/build_recip.log; exit 1)

$(OFDM_BUILD)/obj_cordic/tb_cordic: rtl/vrx_cordic.v dv/ofdm/tb_cordic.sv $(COVERAGE_DEPS)
	@mkdir -p $(OFDM_BUILD)
	verilator $(OFDM_VFLAGS) --top-module tb_cordic --Mdir $(OFDM_BUILD)/obj_cordic -o tb_cordic \
	    rtl/vrx_cordic.v dv/ofdm/tb_cordic.sv > $(OFDM_BUILD)/build_cordic.log 2>&1 || \
	    (cat $(OFDM_BUILD)/build_cordic.log; exit 1)

.PHONY: test-ofdm
test-ofdm: $(OFDM_BUILD)/obj_ofdm/tb_ofdm $(OFDM_BUILD)/obj_recip/tb_recip $(OFDM_BUILD)/obj_cordic/tb_cordic
	python3 dv/ofdm/gen_ofdm.py $(OFDM_BUILD)/cases
	@pass=0; fail=0; known=0; \
	for name in recip cordic $$(cat $(OFDM_BUILD)/cases/list.txt); do \
	    if [ $$name = recip ] || [ $$name = cordic ]; then \
	        $(OFDM_BUILD)/obj_$$name/tb_$$name +verilator+seed+11 > $(OFDM_BUILD)/$$name.log 2>&1; \
	    else \
	        $(OFDM_BUILD)/obj_ofdm/tb_ofdm +verilator+seed+11 +verilator+rand+reset+2 \
	            +case=$$name +dir=$(OFDM_BUILD)/cases > $(OFDM_BUILD)/$$name.log 2>&1; \
	    fi; \
	    reason=$$(sed -n "s/^$$name //p" $(OFDM_KNOWN)); \
	    if grep -q "^TEST PASSED $$name" $(OFDM_BUILD)/$$name.log; then \
	        pass=$$((pass + 1)); grep -h "^$$name:\|^TEST" $(OFDM_BUILD)/$$name.log; \
	        [ -z "$$reason" ] || echo "($$name is listed as a known failure)"; \
	    else \
	        fail=$$((fail + 1)); echo "TEST FAILED $$name (see $(OFDM_BUILD)/$$name.log)"; \
	        grep -m 5 "ERROR\|TEST FAILED\|Assertion\|%Error" $(OFDM_BUILD)/$$name.log; \
	        if [ -n "$$reason" ]; then known=$$((known + 1)); echo "known failure: $$reason"; fi; \
	    fi; \
	done; \
	echo "$$pass passed, $$fail failed ($$known known)"; \
	test $$fail -eq $$known

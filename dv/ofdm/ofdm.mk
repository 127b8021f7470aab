# vrx_ofdm and vrx_recip unit tests, run from the repository root
OFDM_BUILD := build/ofdm
OFDM_RTL := rtl/vrx_mult.v rtl/vrx_ram_sp.v rtl/vrx_recip.v rtl/vrx_ofdm_llr.v rtl/vrx_ofdm.v
OFDM_SVA := dv/sva/vrx_ofdm_sva.sv dv/sva/vrx_ofdm_bind.sv
OFDM_VFLAGS := --binary --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal -Irtl --x-assign unique --x-initial unique

$(OFDM_BUILD)/obj_ofdm/tb_ofdm: $(OFDM_RTL) $(OFDM_SVA) dv/ofdm/tb_ofdm.sv rtl/vrx_defs.vh
	@mkdir -p $(OFDM_BUILD)
	verilator $(OFDM_VFLAGS) --top-module tb_ofdm --Mdir $(OFDM_BUILD)/obj_ofdm -o tb_ofdm \
	    $(OFDM_RTL) $(OFDM_SVA) dv/ofdm/tb_ofdm.sv > $(OFDM_BUILD)/build_ofdm.log 2>&1 || \
	    (cat $(OFDM_BUILD)/build_ofdm.log; exit 1)

$(OFDM_BUILD)/obj_recip/tb_recip: rtl/vrx_recip.v dv/ofdm/tb_recip.sv
	@mkdir -p $(OFDM_BUILD)
	verilator $(OFDM_VFLAGS) --top-module tb_recip --Mdir $(OFDM_BUILD)/obj_recip -o tb_recip \
	    rtl/vrx_recip.v dv/ofdm/tb_recip.sv > $(OFDM_BUILD)/build_recip.log 2>&1 || \
	    (cat $(OFDM_BUILD)/build_recip.log; exit 1)

.PHONY: test-ofdm
test-ofdm: $(OFDM_BUILD)/obj_ofdm/tb_ofdm $(OFDM_BUILD)/obj_recip/tb_recip
	python3 dv/ofdm/gen_ofdm.py $(OFDM_BUILD)/cases
	@pass=0; fail=0; \
	for name in recip $$(cat $(OFDM_BUILD)/cases/list.txt); do \
	    if [ $$name = recip ]; then \
	        $(OFDM_BUILD)/obj_recip/tb_recip +verilator+seed+11 > $(OFDM_BUILD)/$$name.log 2>&1; \
	    else \
	        $(OFDM_BUILD)/obj_ofdm/tb_ofdm +verilator+seed+11 +verilator+rand+reset+2 \
	            +case=$$name +dir=$(OFDM_BUILD)/cases > $(OFDM_BUILD)/$$name.log 2>&1; \
	    fi; \
	    if grep -q "^TEST PASSED $$name" $(OFDM_BUILD)/$$name.log; then \
	        pass=$$((pass + 1)); grep -h "^$$name:\|^TEST" $(OFDM_BUILD)/$$name.log; \
	    else \
	        fail=$$((fail + 1)); echo "TEST FAILED $$name (see $(OFDM_BUILD)/$$name.log)"; \
	        grep -m 5 "ERROR\|TEST FAILED\|Assertion\|%Error" $(OFDM_BUILD)/$$name.log; \
	    fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

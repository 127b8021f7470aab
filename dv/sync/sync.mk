# Unit test of vrx_sync: make -f dv/sync/sync.mk test-sync
SYNC_BUILD ?= $(or $(BUILD_ROOT),build)/sync
VERILATOR ?= verilator

SYNC_RTL := rtl/vrx_sync.v rtl/vrx_sync_control.v rtl/vrx_sync_store.v rtl/vrx_sync_select.v rtl/vrx_sync_job.v \
  rtl/vrx_sync_steps.v rtl/vrx_sync_detect.v \
  rtl/vrx_sync_offset.v rtl/vrx_sync_solve.v rtl/vrx_sync_ofdm.v rtl/vrx_sync_status.v \
  rtl/vrx_sync_header.v rtl/vrx_sync_db.v rtl/vrx_sync_burst.v rtl/vrx_sync_log_table.v
SYNC_DV := dv/sva/vrx_sync_sva.sv dv/sva/vrx_sync_bind.sv dv/sva/vrx_cover_sync.sv dv/sync/tb_sync.sv
SYNC_DEPS := $(SYNC_RTL) $(SYNC_DV) dv/sync/sync_tests.svh rtl/vrx_defs.vh rtl/vrx_sync_ctx.vh

# Two builds: the default one, and a small ring with INDEX_START 3,000 samples below the wrap
SYNC_VARIANTS := default wrap
SYNC_PARAMS_default := +define+TB_NC=4 +define+TB_MAX_SF=12 +define+TB_INDEX_START=32\'d0
SYNC_PARAMS_wrap := +define+TB_NC=2 +define+TB_MAX_SF=8 +define+TB_INDEX_START=32\'hBFFFF448

.PHONY: test-sync

$(SYNC_BUILD)/%/Vtb_sync: $(SYNC_DEPS) $(COVERAGE_DEPS)
	@mkdir -p $(SYNC_BUILD)/$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -j $(VRX_BUILD_JOBS) -Irtl -Idv/sync $(SYNC_PARAMS_$*) --top-module tb_sync -CFLAGS -O1 \
	  --Mdir $(SYNC_BUILD)/$* -o Vtb_sync $(VRX_COVERAGE_FLAGS) $(SYNC_RTL) $(SYNC_DV)

test-sync: $(foreach v,$(SYNC_VARIANTS),$(SYNC_BUILD)/$(v)/Vtb_sync)
	@pass=0; fail=0; \
	for v in $(SYNC_VARIANTS); do \
	  echo "vrx_sync unit test, $$v build"; \
	  $(SYNC_BUILD)/$$v/Vtb_sync +verilator+seed+7 | tee $(SYNC_BUILD)/$$v/run.txt; \
	  p=$$(grep -c '^PASS ' $(SYNC_BUILD)/$$v/run.txt); \
	  f=$$(grep -c '^FAIL ' $(SYNC_BUILD)/$$v/run.txt); \
	  if ! grep -q '^[0-9]* passed, [0-9]* failed' $(SYNC_BUILD)/$$v/run.txt; then f=$$((f + 1)); \
	    echo "FAIL $$v build: the run ended without its summary line"; fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

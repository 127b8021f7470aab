# vrx_ingest unit test and RAM wrapper test, run from the repository root
INGEST_BUILD ?= $(BUILD_ROOT)/ingest
# INGEST_FLAGS passes options such as --jobs to run_ingest.py
INGEST_FLAGS ?=

.PHONY: test-ingest
test-ingest:
	python3 dv/ingest/run_ingest.py --build $(INGEST_BUILD) $(INGEST_FLAGS)

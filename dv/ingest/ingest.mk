# vrx_ingest unit test and RAM wrapper test, run from the repository root
INGEST_BUILD ?= build/ingest

.PHONY: test-ingest
test-ingest:
	python3 dv/ingest/run_ingest.py --build $(INGEST_BUILD)

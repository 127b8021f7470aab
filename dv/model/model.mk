# Reference model self-checks and test case generation

MODEL_DIR := dv/model
MODEL_BUILD ?= $(BUILD_ROOT)/model
MODEL_CASES := $(filter-out dv/tests/cases/tb_%.json,$(wildcard dv/tests/cases/*.json))
MODEL_SOURCES := $(wildcard $(MODEL_DIR)/*.py)

.PHONY: test-model model-cases chain-bound lead-study

test-model:
	mkdir -p $(MODEL_BUILD)
	python3 $(MODEL_DIR)/test_model.py --build $(MODEL_BUILD)

model-cases: $(patsubst dv/tests/cases/%.json,$(MODEL_BUILD)/cases/%/stim.txt,$(MODEL_CASES))

$(MODEL_BUILD)/cases/%/stim.txt: dv/tests/cases/%.json $(MODEL_SOURCES)
	python3 $(MODEL_DIR)/gen_case.py $< $(@D)

# OTHER, leading offsets, centroid limits, losses and f errors of single-path packets at SF7
# near the 90% detection point, in the double flavour
LEAD_PACKETS ?= 4000

lead-study:
	python3 $(MODEL_DIR)/test_model.py --lead-study -5.5 -5.07 --packets $(LEAD_PACKETS) --jobs 2

# Scheduler bounds over the chains of a packet (specification, Start bound)
chain-bound:
	python3 $(MODEL_DIR)/chain_bound.py --channels 8 --max-sf 10 11 12
	python3 $(MODEL_DIR)/chain_bound.py --channels 6 1 --max-sf 8 9

# Reference model self-checks and test case generation

MODEL_DIR := dv/model
MODEL_BUILD ?= build/model
MODEL_CASES := $(filter-out dv/tests/cases/tb_%.json,$(wildcard dv/tests/cases/*.json))
MODEL_SOURCES := $(wildcard $(MODEL_DIR)/*.py)

.PHONY: test-model model-cases

test-model:
	mkdir -p $(MODEL_BUILD)
	python3 $(MODEL_DIR)/test_model.py --build $(MODEL_BUILD)

model-cases: $(patsubst dv/tests/cases/%.json,$(MODEL_BUILD)/cases/%/stim.txt,$(MODEL_CASES))

$(MODEL_BUILD)/cases/%/stim.txt: dv/tests/cases/%.json $(MODEL_SOURCES)
	python3 $(MODEL_DIR)/gen_case.py $< $(@D)

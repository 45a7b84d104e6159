# Reference model tests

MODEL_BUILD := $(BUILD)/model
PYTHON ?= python3

UNIT_TESTS += test-model

.PHONY: test-model
test-model:
	@mkdir -p $(MODEL_BUILD)
	PYTHONPATH=dv/model PYTHONPYCACHEPREFIX=$(MODEL_BUILD)/pycache $(PYTHON) -m pytest \
		-p no:cacheprovider -v -s dv/model/tests --junitxml=$(MODEL_BUILD)/results.xml

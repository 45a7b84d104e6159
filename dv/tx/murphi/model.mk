# Model checks of the sync link, outside CI

TX_MODEL_CHECK_BUILD := $(BUILD)/tx/model_check
TX_MODEL_CHECK_TIMEOUT ?= 300

.PHONY: model

# Every sync link model of the specification
model:
	@rm -rf $(TX_MODEL_CHECK_BUILD) && mkdir -p $(TX_MODEL_CHECK_BUILD)
	@python3 dv/tx/murphi/run_models.py --build $(TX_MODEL_CHECK_BUILD) \
	  --timeout $(TX_MODEL_CHECK_TIMEOUT) --jobs $(JOBS)

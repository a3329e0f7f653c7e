MODEL_BUILD ?= $(BUILD)/model

.PHONY: model
model:
	command -v rumur >/dev/null || apt-get install -y rumur
	models/run_models.sh $(MODEL_BUILD)

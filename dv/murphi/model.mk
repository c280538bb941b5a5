# Murphi models, run outside CI

MODEL_BUILD ?= $(BUILD)/model
MODEL_LIMIT ?= 300

MODELS += model-murphi

.PHONY: model-murphi
model-murphi:
	MODEL_BUILD=$(MODEL_BUILD) MODEL_LIMIT=$(MODEL_LIMIT) sh $(ROOT)/dv/murphi/run.sh

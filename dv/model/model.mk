MODEL_DIR := dv/model
MODEL_PYTHON ?= python3
MODEL_TESTS := $(sort $(wildcard $(MODEL_DIR)/tests/test_*.py))
MODEL_SOURCES := $(wildcard $(MODEL_DIR)/dlp_model/*.py)
VECTOR_DIR ?= build/vectors

# vector set of one scenario and seed: $(call model_vectors,<test>,<seed>)
model_vectors = PYTHONPATH=$(MODEL_DIR) $(MODEL_PYTHON) -m dlp_model.vectors --test $(1) --seed $(2) --out $(VECTOR_DIR)/$(1)_s$(2)

.PHONY: model-test model-vectors

model-test:
	PYTHONPATH=$(MODEL_DIR) $(MODEL_PYTHON) -m pytest -q $(MODEL_TESTS)

model-vectors:
	$(call model_vectors,$(TEST),$(or $(SEED),1))

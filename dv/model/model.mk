# reference model: self-tests, vector sets, code table and accuracy

MODEL_DIR := dv/model
MODEL_BUILD := $(abspath $(BUILD))/model
MODEL_CASES := $(wildcard dv/tests/cases/*.json)
PYTEST := $(PYTHON) -m pytest -p no:cacheprovider

.PHONY: model-test model-slow model-vectors model-codes accuracy model-rotation-fer

model-test:
	cd $(MODEL_DIR) && $(PYTEST) -q -m "not slow" tests

model-slow:
	cd $(MODEL_DIR) && MODEL_SUITE=model-slow $(PYTEST) -q -m slow tests

MODEL_SOURCES := $(wildcard $(MODEL_DIR)/mgzmodel/*.py)
MODEL_JOBS ?= $(shell nproc)
MODEL_VECTOR_STAMP := $(MODEL_BUILD)/vectors/.complete
# cases a process, so that MODEL_JOBS processes share the list
model_batch = $(shell echo $$(( ($(words $(MODEL_CASES)) + $(MODEL_JOBS) - 1) / $(MODEL_JOBS) )))

# the stamp is written only when every case was generated
model-vectors:
	@mkdir -p $(MODEL_BUILD)/vectors
	@rm -f $(MODEL_VECTOR_STAMP)
	@for case in $(MODEL_CASES); do rm -rf $(MODEL_BUILD)/vectors/$$(basename $$case .json); done
	cd $(MODEL_DIR) && printf '%s\n' $(abspath $(MODEL_CASES)) | \
	  xargs -P $(MODEL_JOBS) -n $(model_batch) $(PYTHON) -m mgzmodel.vectors --into $(MODEL_BUILD)/vectors
	@touch $(MODEL_VECTOR_STAMP)

# made again only when a case or the model changed
$(MODEL_VECTOR_STAMP): $(MODEL_CASES) $(MODEL_SOURCES)
	@$(MAKE) --no-print-directory model-vectors

model-codes:
	@mkdir -p $(MODEL_BUILD)
	cd $(MODEL_DIR) && $(PYTHON) -m mgzmodel.table $(MODEL_BUILD)/codes.rst

accuracy:
	@mkdir -p $(MODEL_BUILD)
	cd $(MODEL_DIR) && $(PYTHON) -m mgzmodel.accuracy --frames 500 --out $(MODEL_BUILD)/accuracy.txt

ROTATION_FRAMES ?= 400
ROTATION_JOBS ?= 2

model-rotation-fer:
	@mkdir -p $(MODEL_BUILD)
	cd $(MODEL_DIR) && $(PYTHON) -m mgzmodel.rotation --frames $(ROTATION_FRAMES) --jobs $(ROTATION_JOBS) --out $(MODEL_BUILD)/rotation_fer.txt

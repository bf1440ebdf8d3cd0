MODEL_BUILD := build/model
PYTHON ?= python3

.PHONY: model-test model-cases model-cases-check accuracy accuracy-small

model-test:
	$(PYTHON) dv/model/test_model.py

model-cases:
	$(PYTHON) dv/gen/dof_gen.py

# regenerate every case and require the committed files to match
model-cases-check:
	rm -rf $(MODEL_BUILD)/cases
	mkdir -p $(MODEL_BUILD)/cases
	$(PYTHON) dv/gen/dof_gen.py --out $(MODEL_BUILD)/cases
	for name in $$(ls $(MODEL_BUILD)/cases); do \
	  diff -r dv/tests/cases/$$name $(MODEL_BUILD)/cases/$$name || exit 1; \
	done

accuracy-small:
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/dof_accuracy.py --size 320x180 > $(MODEL_BUILD)/accuracy_small.txt; \
	  status=$$?; cat $(MODEL_BUILD)/accuracy_small.txt; exit $$status

# full size, several minutes per sequence
accuracy:
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/dof_accuracy.py --size 1920x1080 > $(MODEL_BUILD)/accuracy.txt; \
	  status=$$?; cat $(MODEL_BUILD)/accuracy.txt; exit $$status

MODEL_BUILD ?= $(BUILD)/model
PYTHON ?= python3

.PHONY: model model-test model-cases model-cases-check model-schedule accuracy accuracy-small \
  accuracy-prior accuracy-prior-1080p

# the model's own checks, the committed cases and the row schedule
model: model-test model-cases-check model-schedule

model-test:
	$(PYTHON) dv/model/test_model.py

model-cases:
	$(PYTHON) dv/gen/dof_gen.py

# regenerate every case and require the committed files to match
model-cases-check:
	$(PYTHON) dv/model/check_cases.py

# row completion schedule at 1920x1080, L=4, W=11, K=1
model-schedule:
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/dof_schedule.py --size 1920x1080 --levels 4 --window 11 --iterations 1 \
	  --line-period 8500 > $(MODEL_BUILD)/schedule.txt; \
	  status=$$?; cat $(MODEL_BUILD)/schedule.txt; exit $$status

accuracy-small:
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/dof_accuracy.py --size 320x180 > $(MODEL_BUILD)/accuracy_small.txt; \
	  status=$$?; cat $(MODEL_BUILD)/accuracy_small.txt; exit $$status

# full size, several minutes per sequence
accuracy:
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/dof_accuracy.py --size 1920x1080 > $(MODEL_BUILD)/accuracy.txt; \
	  status=$$?; cat $(MODEL_BUILD)/accuracy.txt; exit $$status

# prior flow at 960x540, L=3, W=7, K=1, 60 px per frame, with and without the map, about
# 16 minutes
accuracy-prior:
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/dof_prior_accuracy.py --size 960x540 --frames 20 > $(MODEL_BUILD)/accuracy_prior.txt; \
	  status=$$?; cat $(MODEL_BUILD)/accuracy_prior.txt; exit $$status

# the same at 1920x1080, L=4, W=11, K=1, about 175 s of processor time per frame after the
# first, so 21 frames take about an hour on one processor
accuracy-prior-1080p:
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) dv/model/dof_prior_accuracy.py --size 1920x1080 --levels 4 --window-sel 3 \
	  --iterations 1 --frames 21 > $(MODEL_BUILD)/accuracy_prior_1080p.txt; \
	  status=$$?; cat $(MODEL_BUILD)/accuracy_prior_1080p.txt; exit $$status

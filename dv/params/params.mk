MEASURE_BUILD ?= $(BUILD)/measure-1080p
MEASURE_CASES := $(MEASURE_BUILD)/cases
MEASURE_CASE_NAMES := translate_1920x1080 translate_1920x1080_pair translate_1920x1080_first
MEASURE_PRIOR_BUILD ?= $(BUILD)/measure-1080p-prior
MEASURE_PRIOR_CASE_NAMES := prior_translate_1920x1080
MEASURE_INPUTS := dv/gen/dof_gen.py dv/gen/dof_scenes.py dv/model/dof_model.py

.PHONY: measure-1080p measure-1080p-prior

# 1920x1080 latency, backpressure and schedule runs, outside CI; the frames stay in the build folder
measure-1080p: $(foreach name,$(MEASURE_CASE_NAMES),$(MEASURE_CASES)/$(name)/cfg)
	@status=0; \
	$(PYTHON) dv/run_tests.py --jobs 2 --build-jobs 2 --build-timeout 7200 --build $(MEASURE_BUILD) \
	  --plusarg +cases=$(MEASURE_CASES) --sim-command '$(SIM_TEST_COMMAND)' \
	  $(if $(TESTS),--only '$(TESTS)') dv/params/measure.list || status=1; \
	$(PYTHON) dv/params/measure_1080p.py $(MEASURE_BUILD)/logs | tee $(MEASURE_BUILD)/figures.txt || status=1; \
	exit $$status

$(MEASURE_CASES)/%/cfg: $(MEASURE_INPUTS)
	mkdir -p $(MEASURE_CASES)
	$(PYTHON) dv/gen/dof_gen.py --out $(MEASURE_CASES) $*

# the same targets with PRIOR_ENABLE set in every frame, outside CI
measure-1080p-prior: $(foreach name,$(MEASURE_PRIOR_CASE_NAMES),$(MEASURE_CASES)/$(name)/cfg)
	@status=0; \
	$(PYTHON) dv/run_tests.py --jobs 2 --build-jobs 2 --build-timeout 7200 --build $(MEASURE_PRIOR_BUILD) \
	  --plusarg +cases=$(MEASURE_CASES) --sim-command '$(SIM_TEST_COMMAND)' \
	  $(if $(TESTS),--only '$(TESTS)') dv/params/measure_prior.list || status=1; \
	$(PYTHON) dv/params/measure_1080p.py --prior $(MEASURE_PRIOR_BUILD)/logs | tee $(MEASURE_PRIOR_BUILD)/figures.txt || status=1; \
	exit $$status

# Proofs run from their own folders, as the proof files name their sources
# relative to them. sby returns non-zero on a failed or undecided proof.
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_JOBS ?= $(JOBS)
SBY ?= sby

# proof folder and task, one entry each; the long tasks run outside make formal
FORMAL_TASKS := \
  sched.ready sched.order sched.reach sched.watch_bmc sched.prior sched.prior_reach \
  rate.slots rate.wait rate.gap_bmc \
  row.lemmas row.lemmas4 row.frames row.reach row.frames_reach row.prior row.prior_frames row.prior_reach \
  coarse.store coarse.store_l1 coarse.store_l2 coarse.store_l3 coarse.prior coarse.prior_l2 coarse.prior_reach \
  band.own band.prior band.prior_reach \
  post.prior post.prior_any post.prior_data post.prior_reach \
  noref.flag noref.flag_reach noref.rows noref.rows_reach noref.pace noref.pace_reach \
  ring.release ring.release_v1 ring.release_reach ring.slots_reach ring.pyr_bmc ring.pyr_reach \
  axi.bmc axi.data axi.abort axi.watch axi.rules axi.watch_cover axi.limits_cover \
  line_store.image line_store.search line_store.gradient
FORMAL_LONG_TASKS := \
  sched.watch sched.watch_pdr \
  rate.gap rate.reach band.wrap noref.pace_deep ring.slots ring.pyr post.prior_abort \
  axi.full \
  line_store.image_data line_store.search_data line_store.gradient_data

# prior map tasks of more than about 2 minutes of processor time, which make
# formal-ci leaves out
FORMAL_CI_SKIP := sched.prior sched.prior_reach post.prior band.prior
formal-ci: export FORMAL_CI := 1

# the longest tasks start first, so that make -j does not leave one of them to
# run alone at the end
FORMAL_FIRST := sched.reach band.own sched.watch_bmc sched.ready row.lemmas
FORMAL_ORDER = $(foreach task,$(FORMAL_FIRST),$(filter $(task),$(FORMAL_TASKS))) \
  $(filter-out $(FORMAL_FIRST),$(FORMAL_TASKS))
FORMAL_RUN = $(if $(filter 1,$(FORMAL_CI)),$(filter-out $(FORMAL_CI_SKIP),$(FORMAL_ORDER)),$(FORMAL_ORDER))

.PHONY: formal formal-long formal-axi formal-axi-full formal-line-store formal-sched formal-rate formal-row formal-coarse formal-band formal-post formal-noref formal-ring formal-sva

formal:
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-task-,$(FORMAL_RUN))

formal-long:
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-task-,$(FORMAL_LONG_TASKS))

formal-axi: $(addprefix formal-task-,$(filter axi.%,$(FORMAL_TASKS)))
formal-line-store: $(addprefix formal-task-,$(filter line_store.%,$(FORMAL_TASKS)))
formal-sched: $(addprefix formal-task-,$(filter sched.%,$(FORMAL_TASKS)))
formal-rate: $(addprefix formal-task-,$(filter rate.%,$(FORMAL_TASKS)))
formal-row: $(addprefix formal-task-,$(filter row.%,$(FORMAL_TASKS)))
formal-coarse: $(addprefix formal-task-,$(filter coarse.%,$(FORMAL_TASKS)))
formal-band: $(addprefix formal-task-,$(filter band.%,$(FORMAL_TASKS)))
formal-post: $(addprefix formal-task-,$(filter post.%,$(FORMAL_TASKS)))
formal-noref: $(addprefix formal-task-,$(filter noref.%,$(FORMAL_TASKS)))
formal-ring: $(addprefix formal-task-,$(filter ring.%,$(FORMAL_TASKS)))

formal-task-%: FORCE
	@mkdir -p $(FORMAL_BUILD)
	@proof=$(basename $*); task=$(subst .,,$(suffix $*)); \
	if (cd formal/$$proof && $(SBY) -f -d $(FORMAL_BUILD)/$${proof}_$$task $$proof.sby $$task) \
	    > $(FORMAL_BUILD)/$${proof}_$$task.log 2>&1; then \
	  echo "formal $$proof $$task: $$(cat $(FORMAL_BUILD)/$${proof}_$$task/status)"; \
	else \
	  echo "formal $$proof $$task: FAILED"; grep -h "summary\|DONE\|ERROR" $(FORMAL_BUILD)/$${proof}_$$task.log | sed 's/^/  /'; \
	  exit 1; \
	fi

# the unbounded attempt on every AXI property, which does not converge and is
# not part of make formal
formal-axi-full: formal-task-axi.prove

# the same properties as concurrent assertions, bound into the unit testbenches
formal-sva:
	@$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(FORMAL_BUILD)/sva \
	  --sim-command '$(SIM_TEST_COMMAND)' formal/tests.list

# proofs run from their own folders, as the proof files name their sources
# relative to them, and sby returns non-zero on a failed or undecided proof
FORMAL_BUILD := $(abspath $(BUILD))/formal
SBY ?= sby

FORMAL_AXI_TASKS := bmc data full limits limits_cover
FORMAL_LINE_STORE_TASKS := image search gradient image_data search_data gradient_data

.PHONY: formal formal-axi formal-axi-full formal-line-store formal-sva

formal:
	@status=0; \
	$(MAKE) --no-print-directory formal-axi || status=1; \
	$(MAKE) --no-print-directory formal-line-store || status=1; \
	exit $$status

formal-axi:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for task in $(FORMAL_AXI_TASKS); do \
	  if (cd formal/axi && $(SBY) -f axi.sby -d $(FORMAL_BUILD)/axi_$$task $$task) \
	      > $(FORMAL_BUILD)/axi_$$task.log 2>&1; then \
	    echo "formal axi $$task: $$(cat $(FORMAL_BUILD)/axi_$$task/status)"; \
	  else \
	    echo "formal axi $$task: FAILED"; grep -h "summary" $(FORMAL_BUILD)/axi_$$task.log; status=1; \
	  fi; \
	done; \
	exit $$status

# the unbounded attempt, kept apart because it does not yet converge
formal-axi-full:
	@mkdir -p $(FORMAL_BUILD)
	cd formal/axi && $(SBY) -f axi.sby -d $(FORMAL_BUILD)/axi_prove prove

formal-line-store:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for task in $(FORMAL_LINE_STORE_TASKS); do \
	  if (cd formal/line_store && $(SBY) -f line_store.sby -d $(FORMAL_BUILD)/line_store_$$task $$task) \
	      > $(FORMAL_BUILD)/line_store_$$task.log 2>&1; then \
	    echo "formal line_store $$task: $$(cat $(FORMAL_BUILD)/line_store_$$task/status)"; \
	  else \
	    echo "formal line_store $$task: FAILED"; grep -h "summary" $(FORMAL_BUILD)/line_store_$$task.log; status=1; \
	  fi; \
	done; \
	exit $$status

# the same properties as concurrent assertions, bound into the unit testbenches
formal-sva:
	@$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build $(FORMAL_BUILD)/sva \
	  --sim-command '$(SIM_TEST_COMMAND)' formal/tests.list

# layout build: MAX_WIDTH 640 and V_RANGE 15, the other parameters at their
# defaults
PNR_DEFINES := +define+DOF_MAX_WIDTH=640 +define+DOF_V_RANGE=15

# Without PNR_TOP, make pnr and make equivalence take every unit of dof_top,
# each in its own folder as PNR_TOP=<unit> does, because the layout build is
# far past the size of one run of the flow. The units are listed by the size
# of their layout, largest first, so that a run with PNR_JOBS above 1 ends
# sooner.
PNR_UNITS ?= dof_grad dof_pyr dof_warp dof_band dof_post dof_axi dof_sched dof_csr dof_solve dof_ingest
PNR_EACH_UNIT := $(filter undefined,$(origin PNR_TOP))

# units of dof_top: the modules it instantiates that have their own file in rtl/
pnr_open := (
PNR_TOP_UNITS := $(filter $(basename $(notdir $(wildcard rtl/dof_*.sv))), $(shell sed -nE \
  's/^\s*(dof_[a-z0-9_]+)\s+(\#|[a-z0-9_]+\s*[$(pnr_open)]).*/\1/p' rtl/dof_top.sv))

# One unit at a time with every core by default, because dof_grad takes 3.98 GB
# to lay out and 3.56 GB to check, and two builds at once would pass the 4 GB
# allowed for a run.
PNR_JOBS ?= 1
PNR_TOP ?= $(TOP)
PNR_CORES ?= $(shell nproc)
PNR_ROOT := $(BUILD)/pnr
PNR_BUILD := $(PNR_ROOT)/$(PNR_TOP)
PNR_SDC := syn/dof_pnr.sdc
PNR_NETLIST := $(PNR_BUILD)/synth/$(PNR_TOP).v
PNR_STAGES := $(PNR_BUILD)/synth/stages
PNR_FLOW_DIR := $(PNR_BUILD)/flow
PNR_RESULTS := $(PNR_FLOW_DIR)/results/asap7/dof/base
PNR_REPORTS := $(PNR_FLOW_DIR)/reports/asap7/dof/base
PNR_LOGS := $(PNR_FLOW_DIR)/logs/asap7/dof/base
pnr_routed = $(PNR_ROOT)/$(1)/flow/results/asap7/dof/base/6_final.v
EQUIV_NETLIST ?= $(call pnr_routed,$(PNR_TOP))
EQUIV_DIR := $(PNR_BUILD)/equivalence/$(basename $(notdir $(EQUIV_NETLIST)))
GATE_DIR := $(PNR_BUILD)/gate

# wall clock and largest resident set of a step, appended to a file of
# figures that pnr_summary.py reads
PNR_TIME = /usr/bin/time -f '$(1)_seconds %e\n$(1)_peak_kb %M' -o
PNR_TABLE = $(PYTHON) syn/pnr/pnr_summary.py table $(PNR_ROOT)

include tools/pnr.mk

.PHONY: pnr-synth pnr-flops pnr pnr-flow pnr-summary equivalence gate-sim gate-reset gate-flow \
  pnr-jobs pnr-gate pnr-units

ifneq ($(PNR_EACH_UNIT),)

# every unit, then one table that fails on any miss or missing figure
pnr: pnr-units
	@mkdir -p $(PNR_ROOT)
	@$(MAKE) --no-print-directory -j$(PNR_JOBS) pnr-jobs
	@$(PNR_TABLE) --gate $(PNR_ROOT)/$(TOP)/gate-sim.txt $(PNR_UNITS) | tee $(PNR_ROOT)/table.txt

# A name that is no unit of dof_top fails, and so does a default list that
# leaves a unit out. PNR_UNITS given on the command line may take a few units.
pnr-units:
	@if [ -z "$(PNR_TOP_UNITS)" ]; then echo "pnr: no units found in rtl/dof_top.sv"; exit 1; fi
	@if [ -n "$(filter-out $(PNR_TOP_UNITS),$(PNR_UNITS))" ]; then \
	  echo "pnr: not units of $(TOP): $(filter-out $(PNR_TOP_UNITS),$(PNR_UNITS))"; exit 1; fi
	@if [ -n "$(filter-out $(PNR_UNITS),$(PNR_TOP_UNITS))" ]; then \
	  echo "pnr: units of $(TOP) left out: $(filter-out $(PNR_UNITS),$(PNR_TOP_UNITS))"; \
	  test "$(origin PNR_UNITS)" != file; fi

# units with a routed netlist, one check at a time
PNR_ROUTED_UNITS := $(foreach unit,$(PNR_UNITS),$(if $(wildcard $(call pnr_routed,$(unit))),$(unit)))

equivalence:
	@if [ -z "$(PNR_ROUTED_UNITS)" ]; then echo "equivalence: no routed netlist in $(PNR_ROOT)"; exit 1; fi
	@$(MAKE) --no-print-directory -j1 $(addprefix equivalence-unit-,$(PNR_ROUTED_UNITS))
	@$(PNR_TABLE) --equivalence-only $(PNR_ROUTED_UNITS) | tee $(PNR_ROOT)/equivalence.txt

else

pnr: pnr-synth
	@$(MAKE) --no-print-directory pnr-flow

# routed netlist against the RTL of the same build, or the synthesized one
# with EQUIV_NETLIST=$(PNR_NETLIST)
equivalence:
	@rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)/in
	cp $(EQUIV_NETLIST) $(EQUIV_DIR)/in/net.v
	cp -r $(PNR_STAGES) $(EQUIV_DIR)/in/stages
	$(EQUIV_REF_COMMAND) > $(EQUIV_DIR)/reference.log 2>&1
	$(EQUIV_JOB_COMMAND)
	($(EQUIV_COMMAND)) > $(abspath $(EQUIV_DIR))/check.log 2>&1

endif

# Each job of the run records its exit code and figures, and always succeeds,
# so that a failing unit stops no other. The checks of the routed netlists run
# one after another, each behind its own layout, because the largest takes
# nearly the memory allowed for a build. The sub-makes run one step at a time.
pnr_after := $(wordlist 2,$(words $(PNR_UNITS)),$(PNR_UNITS))
pnr_before := $(wordlist 1,$(words $(pnr_after)),$(PNR_UNITS))
$(foreach unit,$(PNR_UNITS),$(eval pnr-check-$(unit): pnr-unit-$(unit)))
$(foreach rule,$(join $(addsuffix :,$(addprefix pnr-check-,$(pnr_after))),$(addprefix |pnr-check-,$(pnr_before))), \
  $(eval $(subst |, | ,$(rule))))

pnr-jobs: $(foreach unit,$(PNR_UNITS),pnr-unit-$(unit) pnr-check-$(unit)) pnr-gate

pnr-unit-%: FORCE
	@rm -rf $(PNR_ROOT)/$*
	@mkdir -p $(PNR_ROOT)/$*
	@echo "pnr $*: started at $$(date +%H:%M)"
	@status=0; \
	$(call PNR_TIME,layout) $(PNR_ROOT)/$*/run.txt \
	  $(MAKE) --no-print-directory -j1 pnr PNR_TOP=$* > $(PNR_ROOT)/$*/pnr.log 2>&1 || status=$$?; \
	echo "layout_exit $$status" >> $(PNR_ROOT)/$*/run.txt; \
	test -f $(PNR_ROOT)/$*/summary.txt || \
	  $(MAKE) --no-print-directory -j1 pnr-summary PNR_TOP=$* >> $(PNR_ROOT)/$*/pnr.log 2>&1 || true; \
	echo "pnr $*: $$(tail -n 1 $(PNR_ROOT)/$*/summary.txt)"

pnr-check-%: FORCE
	@$(MAKE) --no-print-directory equivalence-unit-$*

equivalence-unit-%: FORCE
	@rm -f $(PNR_ROOT)/$*/equivalence.txt
	@if [ ! -f $(call pnr_routed,$*) ]; then echo "equivalence $*: no routed netlist"; exit 0; fi; \
	status=0; \
	$(call PNR_TIME,equivalence) $(PNR_ROOT)/$*/equivalence.txt \
	  $(MAKE) --no-print-directory -j1 equivalence PNR_TOP=$* > $(PNR_ROOT)/$*/equivalence.log 2>&1 || status=$$?; \
	echo "equivalence_exit $$status" >> $(PNR_ROOT)/$*/equivalence.txt; \
	if [ $$status -eq 0 ]; then echo "equivalence $*: proved"; else echo "equivalence $*: FAILED, see equivalence.log"; fi

# the whole layout build synthesized again for the gate-level run
pnr-gate: FORCE
	@mkdir -p $(PNR_ROOT)/$(TOP)
	@rm -f $(PNR_ROOT)/$(TOP)/gate-sim.txt
	@status=0; \
	$(call PNR_TIME,gate) $(PNR_ROOT)/$(TOP)/gate-sim.txt \
	  $(MAKE) --no-print-directory -j1 pnr-synth gate-sim PNR_TOP=$(TOP) > $(PNR_ROOT)/$(TOP)/gate-sim.log 2>&1 || status=$$?; \
	echo "gate_exit $$status" >> $(PNR_ROOT)/$(TOP)/gate-sim.txt; \
	if [ $$status -eq 0 ]; then echo "gate-sim: passed"; else echo "gate-sim: FAILED, see gate-sim.log"; fi

pnr-synth:
	@rm -rf $(PNR_BUILD)/synth
	@mkdir -p $(PNR_BUILD)/synth
	$(PNR_SYNTH_COMMAND) > $(PNR_BUILD)/synth/synth.log 2>&1

# stores that the synthesized netlist keeps in registers, each at most 4,096
# bits
pnr-flops:
	@$(PYTHON) syn/pnr/pnr_summary.py flops $(PNR_NETLIST) | tee $(PNR_BUILD)/flops.txt

# the flow starts from the netlist above, so its own synthesis steps are
# marked as done
pnr-flow:
	@rm -rf $(PNR_FLOW_DIR)
	@mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW_COMMAND) > $(PNR_BUILD)/flow.log 2>&1
	@$(MAKE) --no-print-directory pnr-summary

pnr-summary:
	@$(PYTHON) syn/pnr/pnr_summary.py layout $(PNR_REPORTS) $(PNR_LOGS) | tee $(PNR_BUILD)/summary.txt

# synthesized netlist from unknown values: reset, then one flow test
gate-sim: gate-reset gate-flow

# the netlist comes from pnr-synth, run here when the build has none
gate-reset:
	@test -f $(PNR_NETLIST) || $(MAKE) --no-print-directory pnr-synth
	@mkdir -p $(GATE_DIR)
	$(GATE_RESET_COMMAND) > $(GATE_DIR)/reset.log 2>&1
	@grep -q '^PASS' $(GATE_DIR)/reset.log

gate-flow:
	@test -f $(PNR_NETLIST) || $(MAKE) --no-print-directory pnr-synth
	@mkdir -p $(GATE_DIR)
	$(GATE_FLOW_COMMAND) > $(GATE_DIR)/flow.log 2>&1
	@grep -q '^TEST flow PASSED' $(GATE_DIR)/flow.log

# layout build: MAX_WIDTH 640 and V_RANGE 15, the other parameters at their
# defaults
PNR_DEFINES := +define+DOF_MAX_WIDTH=640 +define+DOF_V_RANGE=15
PNR_TOP ?= $(TOP)
PNR_CORES ?= 4
PNR_BUILD := $(BUILD)/pnr/$(PNR_TOP)
PNR_SDC := syn/dof_pnr.sdc
PNR_NETLIST := $(PNR_BUILD)/synth/$(PNR_TOP).v
PNR_STAGES := $(PNR_BUILD)/synth/stages
PNR_FLOW_DIR := $(PNR_BUILD)/flow
PNR_RESULTS := $(PNR_FLOW_DIR)/results/asap7/dof/base
PNR_REPORTS := $(PNR_FLOW_DIR)/reports/asap7/dof/base
PNR_LOGS := $(PNR_FLOW_DIR)/logs/asap7/dof/base
EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQUIV_DIR := $(PNR_BUILD)/equivalence/$(basename $(notdir $(EQUIV_NETLIST)))
GATE_DIR := $(PNR_BUILD)/gate

include tools/pnr.mk

.PHONY: pnr-synth pnr-flops pnr pnr-flow pnr-summary equivalence gate-sim gate-reset gate-flow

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
pnr: pnr-synth
	@$(MAKE) --no-print-directory pnr-flow

pnr-flow:
	@rm -rf $(PNR_FLOW_DIR)
	@mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW_COMMAND) > $(PNR_BUILD)/flow.log 2>&1
	@$(MAKE) --no-print-directory pnr-summary

pnr-summary:
	@$(PYTHON) syn/pnr/pnr_summary.py layout $(PNR_REPORTS) $(PNR_LOGS) | tee $(PNR_BUILD)/summary.txt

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

# synthesis, router, equivalence check and gate-level simulator of the layout
# build, with the names that syn/pnr.mk gives

PNR_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
PNR_CELL_LIBS = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
PNR_MACRO_LIBS = $(foreach name,$(MACRO_NAMES),$(PNR_LIB_DIR)/$(name).lib)

# cells before macros, because the first library sets the time unit; registers
# keep their polarity, macros stay even where nothing reads them, and the
# inner stages guide the equivalence check
PNR_SYNTH_COMMAND = gatesyn --top $(PNR_TOP) $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc $(PNR_SDC) --same-polarity --keep-macros --threads $(PNR_CORES) --stages $(PNR_STAGES) \
  --stat $(PNR_BUILD)/synth/cells.txt -o $(PNR_NETLIST) $(PNR_DEFINES) -f $(DESIGN_LIST)

# Detailed routing of dof_grad leaves out laypnr's timing (-no_timing), as the
# stock router does, because the timing model lifted that step to 4.4 GB. The
# other arguments are the flow's defaults.
PNR_UNTIMED_ROUTE_UNITS := dof_grad
PNR_ROUTE_ARGS = $(if $(filter $(PNR_TOP),$(PNR_UNTIMED_ROUTE_UNITS)), \
  DETAILED_ROUTE_ARGS='-droute_end_iter 64 -verbose 1 -drc_report_iter_step 5 -no_timing')

# the stock flow with the router in place of openroad; the netlist and
# constraints above stand for its own synthesis, and the sign-off hook counts
# the faults of the routed metal with the router's own check
PNR_FLOW_COMMAND = MAKEFLAGS= make -C $(PNR_FLOW_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(abspath $(PNR_FLOW_DIR)) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES) \
  DOF_TOP=$(PNR_TOP) DOF_NETLIST=$(abspath $(PNR_NETLIST)) DOF_SDC=$(abspath $(PNR_SDC)) \
  DOF_MACROS='$(MACRO_NAMES)' DOF_PNR_DIR=$(abspath syn/pnr) $(PNR_ROUTE_ARGS) \
  DOF_WIRING_CHECK=$(abspath tools/pnr_wiring.tcl) \
  -o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc finish

# reference of the RTL with the macros as boxes, and the job for the routed
# netlist; eqcheck wants its inputs one folder below where it runs. The macros
# are compared at their pins through the boxes file, so their libraries stay
# out of the job. The reference holds x (a constant, an index past an array
# end and a memory read), so an x there may take any value.
EQUIV_REF_COMMAND = gatesyn ref --top $(PNR_TOP) $(addprefix --blackbox ,$(MACRO_NAMES)) \
  -o $(EQUIV_DIR)/in/ref.v --findings $(EQUIV_DIR)/findings.txt $(PNR_DEFINES) -f $(DESIGN_LIST) \
  $(MACRO_MODELS)

# The memory budget covers the search and the Lean checker together. Under
# 3.7 the dof_grad check leaves its stage ladder part way and still proves the
# netlist, within the 4 GB allowed for a build, where 7 let it take 4.9 GB.
EQUIV_WALL_S ?= 3600
EQUIV_RSS_GB ?= 3.7

define EQUIV_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(PNR_TOP)'
verilog_design2_top: '$(PNR_TOP)'
liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(PNR_CELL_LIBS),'$(lib)'))]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
budget_wall_s: $(EQUIV_WALL_S)
budget_rss_gb: $(EQUIV_RSS_GB)
endef
export EQUIV_JOB
empty :=
space := $(empty) $(empty)
comma := ,

# the stages name the macros without defining them, and eqcheck drops every
# stage it cannot read, so each stage gets the box stubs of the reference
EQUIV_HINTS_COMMAND = for stage in $(EQUIV_DIR)/in/stages/*.v; do \
  cat $(EQUIV_DIR)/in/ref.v.boxes >> $$stage || exit 1; done

EQUIV_JOB_COMMAND = printf '%s\n' "$$EQUIV_JOB" > $(EQUIV_DIR)/job.yaml && $(EQUIV_HINTS_COMMAND)
EQUIV_COMMAND = cd $(EQUIV_DIR) && eqcheck --config job.yaml

# netlist from unknown values with the kit's functional cell models
GATE_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_SIM = poppy sim -nospecify $(PNR_DEFINES) $(GATE_CELL_MODELS) $(PNR_NETLIST)
GATE_RESET_COMMAND = $(GATE_SIM) -f dv/gate/reset.f --top tb_gate_reset --seed 1
GATE_FLOW_COMMAND = $(GATE_SIM) -f dv/gate/flow.f --top tb --seed 1 \
  +test=flow +case=translate15_64x16 +seed=1 +no_bp

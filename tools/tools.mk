# team tools that the flow calls
TEAM_TOOLS := gatesyn poppy

# simulator run of one registered test, with braces filled by dv/run_tests.py;
# runs of one file list and option set share one compiled image in the cache,
# which poppy rebuilds when a source or include changes
SIM_CACHE = $(abspath $(BUILD))/sim-cache
SIM_TEST_COMMAND = poppy sim -f {files} --top {top} --seed {seed} -initreg random:{seed} --cache $(SIM_CACHE) {options} {plusargs}

# elaboration check of the module named in $$top, which refuses latches, loops
# and undriven or multiply driven nets, with the macro models as black boxes
ELAB_ONE = gatesyn lint --top $$top --rules chip --no-latches \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
  $(foreach name,$(MACRO_NAMES),--blackbox $(name)) \
  -f $(DESIGN_LIST)

# warnings of the elaboration log, and those that fail the check: an index on
# signals that can pass the end of its array (SV-276), a constant index or a
# part-select start outside its range (SV-250) and a write index wider than
# its memory (SV-254)
ELAB_WARNING := ^Warning:
ELAB_REFUSED := ^Warning: \[SV-(250|254|276)\]

# full default build at the slow corner, with its log kept for the summary
SYNTH_COMMAND = gatesyn tools/synth.tcl $(TOP) $(DESIGN_LIST) $(BUILD)/synth syn/dof.sdc $(PLATFORM_DIR) $(MACRO_NAMES) \
  > $(BUILD)/synth/synth.log 2>&1; status=$$?; cat $(BUILD)/synth/synth.log; exit $$status

# figures of the synthesis reports, one name and value a line; fails on a
# missing report or section
SYNTH_SUMMARY = $(PYTHON) tools/synth_summary.py $(BUILD)/synth $(MACRO_NAMES)

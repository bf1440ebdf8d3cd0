# planted faults, run against copies of rtl/ under $(BUILD)/mutants
PYTHON ?= python3
BUILD ?= build

# units whose own tests pass; a unit joins in the landing where they first do
MUTANT_CI_UNITS := dof_axi dof_band dof_csr dof_grad dof_ingest dof_post dof_pyr dof_sched dof_solve dof_warp
# each copy compiles in seconds in the simulator, against minutes of C++ under Verilator
MUTANT_JOBS ?= $(JOBS)
MUTANT_BUILD_JOBS ?= 1
MUTANT_TOOL ?= sim

MUTANT_RUN = $(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
  --build-jobs $(MUTANT_BUILD_JOBS) --tool $(MUTANT_TOOL) --sim-command '$(SIM_TEST_COMMAND)'

.PHONY: mutants mutants-ci mutants-draw

mutants:
	@$(MUTANT_RUN)

mutants-ci:
	@$(MUTANT_RUN) --units '$(MUTANT_CI_UNITS)'

# adds rows for units that hold fewer than their share, never touches existing rows
mutants-draw:
	@test -n "$(SEED)" || { echo "mutants-draw needs SEED=N"; exit 1; }
	@$(PYTHON) dv/mutants/draw.py --seed $(SEED)

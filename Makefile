SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILD ?= build
JOBS ?= $(shell nproc)
BUILD_JOBS ?= 2
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
PYTHON ?= python3

# file lists in compile order, where a list may name another with -f
DESIGN_LIST := rtl/dof.f
SIM_LIST := rtl/dof_sim.f
expand_list = $(shell awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' $(1) | sed -e 's|//.*||' -e '/^[[:space:]]*$$/d')
DESIGN_FILES := $(call expand_list,$(DESIGN_LIST))
MACRO_MODELS := $(filter rtl/macros/%,$(call expand_list,$(SIM_LIST)))
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))

# the top level, or every module of the design list until it exists
TOP := dof_top
ifneq ($(filter rtl/$(TOP).sv,$(DESIGN_FILES)),)
ELAB_TOPS := $(TOP)
LINT_TOP := $(TOP)
else
ELAB_TOPS := $(filter-out %_pkg,$(basename $(notdir $(DESIGN_FILES))))
LINT_TOP :=
endif

# shipped builds: the default and one corner per parameter
LINT_BUILDS := default width320 width3840 levels2 levels5 vrange7 rows1 rows2
default_DEFINES :=
width320_DEFINES := +define+DOF_MAX_WIDTH=320
width3840_DEFINES := +define+DOF_MAX_WIDTH=3840
levels2_DEFINES := +define+DOF_MAX_LEVELS=2
levels5_DEFINES := +define+DOF_MAX_LEVELS=5
vrange7_DEFINES := +define+DOF_V_RANGE=7
rows1_DEFINES := +define+DOF_WARP_ROWS=1
rows2_DEFINES := +define+DOF_WARP_ROWS=2

VERILATOR_LINT := verilator --quiet --lint-only -Wall $(if $(LINT_TOP),--top-module $(LINT_TOP))
SLANG_LINT := slang -q -Werror $(if $(LINT_TOP),--top $(LINT_TOP))
OPEN_TOOLS := verilator slang sby bitwuzla verible-verilog-format $(PYTHON)
RTL_FORMAT_FILES := $(wildcard rtl/*.sv rtl/common/*.sv rtl/macros/*.sv)
FORMAT_CHECK := verible-verilog-format --verify

include tools/tools.mk
include dv/mutants/mutants.mk
include formal/formal.mk
include dv/model/model.mk
include dv/params/params.mk
include syn/pnr.mk

.PHONY: ci lint test elab synth coverage coverage-build formal-ci check-tools clean FORCE

# The proofs run in the background at a lower priority, so that they take the
# processors that the other steps leave idle and all of them once those end.
# make test builds and runs the top-level tests under Verilator with coverage,
# and make coverage takes their data from it. The wall-clock and processor time
# of every step go to $(BUILD)/ci_times.txt and close the log. Each step reads
# its processor time in a subshell of its own, because a shell that reaps the
# proofs in the background adds their time to the step that is running then.
CI_FORMAL_JOBS ?= $(JOBS)
CI_FORMAL_NICE ?= 10
CI_TIMES := $(BUILD)/ci_times.txt
# user and system seconds of the children that a shell has waited for, from the second
# line of the times builtin
CI_CPU_SECONDS := NR == 2 { split($$1, user, "m"); split($$2, kernel, "m"); \
  printf "%d\n", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }

ci: check-tools
	@mkdir -p $(BUILD); \
	status=0; \
	: > $(CI_TIMES); \
	ci_start=$$(date +%s); \
	snapshot() { times > $(CI_TIMES).$$1; }; \
	seconds() { awk '$(CI_CPU_SECONDS)' $(CI_TIMES).$$1; }; \
	timed() { local name=$$1 start=$$(date +%s) code=0; shift; \
	  ( status=0; "$$@" || status=1; snapshot $$name; exit $$status ) || code=1; \
	  echo "$$name $$(( $$(date +%s) - start )) $$code $$(seconds $$name)" >> $(CI_TIMES); \
	  rm -f $(CI_TIMES).$$name; return $$code; }; \
	( timed formal nice -n $(CI_FORMAL_NICE) $(MAKE) --no-print-directory formal-ci FORMAL_JOBS=$(CI_FORMAL_JOBS) \
	  > $(BUILD)/formal_ci.log 2>&1 ) & formal=$$!; \
	timed lint $(MAKE) --no-print-directory -j$(JOBS) --output-sync=target lint || status=1; \
	timed elab $(MAKE) --no-print-directory elab || status=1; \
	timed mutants $(MAKE) --no-print-directory mutants-ci || status=1; \
	timed test $(MAKE) --no-print-directory test || status=1; \
	timed coverage $(MAKE) --no-print-directory coverage || status=1; \
	wait $$formal || status=1; \
	cat $(BUILD)/formal_ci.log; \
	snapshot ci; \
	echo "ci $$(( $$(date +%s) - ci_start )) $$status $$(seconds ci)" >> $(CI_TIMES); \
	rm -f $(CI_TIMES).ci; \
	echo "wall-clock and processor time of each step"; \
	awk '{ printf "  %-9s %3d min %02d s  %5.1f CPU min%s\n", $$1, $$2 / 60, $$2 % 60, $$4 / 60, $$3 != 0 ? "  failed" : "" }' $(CI_TIMES); \
	exit $$status

check-tools:
	@missing=0; \
	for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  if ! command -v $$tool > /dev/null; then echo "missing tool: $$tool"; missing=1; fi; \
	done; \
	exit $$missing

lint: $(addprefix lint-,$(LINT_BUILDS)) lint-format
	@echo "lint: $(words $(LINT_BUILDS)) builds clean, rtl/ formatted"

# every RTL file as the formatter would write it
lint-format: FORCE
	@status=0; \
	for file in $(RTL_FORMAT_FILES); do \
	  if ! $(FORMAT_CHECK) $$file > /dev/null 2>&1; then echo "not formatted: $$file"; status=1; fi; \
	done; \
	exit $$status

lint-%: FORCE
	@echo "lint $* $($*_DEFINES)"
	@$(VERILATOR_LINT) rtl/lint_waivers.vlt -f $(SIM_LIST) $($*_DEFINES)
	@$(SLANG_LINT) -f $(SIM_LIST) $($*_DEFINES)

TEST_LISTS = $(wildcard dv/*/tests.list formal/tests.list)

# Unit testbenches compile their fast code at -O0, in a quarter or less of the processor
# time of -Os, because most of their runs take under a second. The scheduler
# testbench keeps -Os, as its runs take five times as long at -O0.
UNIT_BUILD_OPTIONS := -MAKEFLAGS OPT_FAST=-O0
UNIT_BUILD_KEEP := dv/sched/sched.f

# Verilator builds carry line coverage, so that make coverage reuses them. The
# top-level tests registered for Verilator run on the outlined coverage build.
test:
	@$(PYTHON) dv/run_tests.py --jobs $(JOBS) --build-jobs $(BUILD_JOBS) --build-timeout 3600 \
	  --build $(BUILD)/tests --coverage --sim-command '$(SIM_TEST_COMMAND)' --single-simulator \
	  --top-build --top-options '$(COVERAGE_TOP_OPTIONS)' --top-build-jobs $(COVERAGE_TOP_JOBS) \
	  --unit-options '$(UNIT_BUILD_OPTIONS)' --unit-options-except '$(UNIT_BUILD_KEEP)' \
	  $(if $(TESTS),--only '$(TESTS)') $(TEST_LISTS)

elab:
	@mkdir -p $(BUILD)/elab; \
	status=0; \
	for top in $(ELAB_TOPS); do \
	  if ! $(ELAB_ONE) > $(BUILD)/elab/$$top.log 2>&1; then \
	    echo "elab $$top: FAILED"; sed 's/^/  /' $(BUILD)/elab/$$top.log; status=1; \
	  elif grep -Eq '$(ELAB_REFUSED)' $(BUILD)/elab/$$top.log; then \
	    echo "elab $$top: FAILED, an index can pass an array end"; \
	    grep -E '$(ELAB_REFUSED)' $(BUILD)/elab/$$top.log | sed 's/^/  /'; status=1; \
	  else \
	    echo "elab $$top: clean"; grep -E '$(ELAB_WARNING)' $(BUILD)/elab/$$top.log | sed 's/^/  /' || true; \
	  fi; \
	done; \
	exit $$status

synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_COMMAND)
	@$(SYNTH_SUMMARY) | tee $(BUILD)/synth/summary.txt

# Line and branch coverage of rtl/ by every Verilator test and every passing
# top-level test of the default build. The top-level build compiles a copy of
# the testbench whose tasks are kept out of line (dv/README.rst).
COVERAGE_TOP_OPTIONS := dv/tb/tb_top.vlt dv/coverage_off.vlt --output-split 3000 --output-split-cfuncs 300 \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
COVERAGE_TOP_JOBS ?= $(if $(filter 1 2 3,$(JOBS)),$(JOBS),4)
COVERAGE_RUN = $(PYTHON) dv/coverage.py --build $(BUILD)/tests --jobs $(JOBS) \
  --build-jobs $(BUILD_JOBS) --top-build-jobs $(COVERAGE_TOP_JOBS) \
  --top-options '$(COVERAGE_TOP_OPTIONS)' --unit-options '$(UNIT_BUILD_OPTIONS)' \
  --unit-options-except '$(UNIT_BUILD_KEEP)' $(TEST_LISTS)

coverage:
	@$(COVERAGE_RUN)

# a machine that limits its large jobs can name its slot command here
COVERAGE_BUILD_PREFIX ?=

coverage-build:
	@$(COVERAGE_BUILD_PREFIX) $(COVERAGE_RUN) --top-build-only

# every proof must end in PASS; an undecided or failed task fails the step
formal-ci:
	@mkdir -p $(BUILD); \
	status=0; \
	$(MAKE) --no-print-directory formal > $(BUILD)/formal.log 2>&1 || status=1; \
	cat $(BUILD)/formal.log; \
	if ! grep -q '^formal ' $(BUILD)/formal.log; then echo "formal: no proof ran"; status=1; fi; \
	if grep '^formal ' $(BUILD)/formal.log | grep -Eqv ': PASS( |$$)'; then status=1; fi; \
	if [ $$status -ne 0 ]; then echo "formal: FAILED"; fi; \
	exit $$status

clean:
	rm -rf $(BUILD)
FORCE:

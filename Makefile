# Piacenza-PCIeSW

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
VENV ?= $(BUILD)/venv
SEED ?= 1
JOBS ?= 2
BUILD_JOBS ?= 1
KNOWN_ISSUES ?= dv/known_issues.txt
FLOW_HOME ?= /opt/orfs/flow
FORMAT_FLAGS := --indentation_spaces=2 --column_limit=100
export BUILD SEED BUILD_JOBS KNOWN_ISSUES

# Record the wall and CPU time of a job under $(BUILD)/times, by its target
TIMED = scripts/timed.sh $@

# Model builds and mutant runs take part in the job server, which makes make -n
# run them too, so a dry run leaves the prefix off and only prints them
DRY_RUN := $(findstring n,$(firstword -$(MAKEFLAGS)))
JOB_SERVER_PREFIX := $(if $(DRY_RUN),,+)

# Shipped builds, each a file list and its top
LIB_TOPS := pza_ram_1p pza_ram_2p pza_sync_2ff pza_reset_sync pza_fifo pza_fifo_ram pza_rr_arb
BUILDS := $(if $(wildcard rtl/lib.f),$(addprefix rtl/lib.f:,$(LIB_TOPS))) \
          $(if $(wildcard rtl/link.f),rtl/link.f:pza_link) \
          $(if $(wildcard rtl/pza.f),rtl/pza.f:pza_top)
CHECKERS.rtl/lib.f := rtl/lib/checkers.f
CHECKERS.rtl/pza.f := $(wildcard rtl/checkers.f)
CHECKERS.rtl/link.f := $(wildcard rtl/link/checkers.f)
list_of = $(word 1,$(subst :, ,$1))
top_of = $(word 2,$(subst :, ,$1))
RTL_LISTS := $(filter-out rtl/checkers.f,$(wildcard rtl/*.f))
UNLISTED := $(filter-out $(foreach build,$(BUILDS),$(call list_of,$(build))),$(RTL_LISTS))

# Macro-tiled RAM shapes, checked with the ASAP7 models and Liberty files
ASAP7_DEFINES := -DPZA_ASAP7 -f rtl/lib/asap7/models.f
ASAP7_SHAPES := pza_ram_1p:1024:64 pza_ram_1p:128:2048 pza_ram_1p:512:100 \
                pza_ram_2p:1024:12 pza_ram_2p:1024:16 pza_ram_2p:128:192 pza_ram_2p:128:320 pza_ram_2p:128:2048
ASAP7_LIBERTY := $(foreach macro,fakeram7_64x256 fakeram7_256x256 fakeregfile_32x46 \
                   fakeregfile_64x64 fakeregfile_128x64,$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
shape_field = $(word $2,$(subst :, ,$1))
shape_name = asap7_$(subst :,_,$1)

# Lint and elaboration jobs: every build, every build with its checkers, and
# every RAM shape, each one on its own so that they run side by side
LINT_JOBS := $(foreach build,$(BUILDS),lint.$(call top_of,$(build)) \
               $(if $(CHECKERS.$(call list_of,$(build))),lint.$(call top_of,$(build)).checkers)) \
             $(foreach shape,$(ASAP7_SHAPES),lint.$(call shape_name,$(shape)))
ELAB_JOBS := $(foreach build,$(BUILDS),elab.$(call top_of,$(build))) \
             $(foreach shape,$(ASAP7_SHAPES),elab.$(call shape_name,$(shape)))

define build_rules
.PHONY: lint.$2 lint.$2.checkers elab.$2
lint.$2: check-lists
	@$$(call require,verilator)
	@$$(call require,slang)
	@$$(TIMED) scripts/lint.sh $1 $2 ""

lint.$2.checkers: check-lists
	@$$(call require,verilator)
	@$$(call require,slang)
	@$$(TIMED) scripts/lint.sh $1 $2 $(CHECKERS.$1)

elab.$2: check-lists
	@$$(call require,yosys)
	@$$(TIMED) scripts/elab.sh $1 $2 $(BUILD)/elab/$2.log
endef

define shape_rules
.PHONY: lint.$(call shape_name,$1) elab.$(call shape_name,$1)
lint.$(call shape_name,$1): check-lists
	@$$(call require,verilator)
	@$$(call require,slang)
	@$$(TIMED) scripts/lint.sh rtl/lib.f $(call shape_field,$1,1) "" $(ASAP7_DEFINES) \
	  -GWIDTH=$(call shape_field,$1,2) -GDEPTH=$(call shape_field,$1,3)

elab.$(call shape_name,$1): check-lists
	@$$(call require,yosys)
	@$$(TIMED) scripts/elab.sh rtl/lib.f $(call shape_field,$1,1) $(BUILD)/elab/$(call shape_name,$1).log \
	  -DPZA_ASAP7 -G WIDTH=$(call shape_field,$1,2) -G DEPTH=$(call shape_field,$1,3) $(ASAP7_LIBERTY)
endef

$(foreach build,$(BUILDS),$(eval $(call build_rules,$(call list_of,$(build)),$(call top_of,$(build)))))
$(foreach shape,$(ASAP7_SHAPES),$(eval $(call shape_rules,$(shape))))

# Test registry: each tests.mk adds TESTS += name:top:file_list, and optionally
# name_ARGS := +plusargs. Tests with the same top and file list share one model.
# A test too long for CI keeps a shorter form in TESTS and registers its full
# run in TESTS_FULL, which make test-full runs.
TESTS :=
TESTS_FULL :=
include $(wildcard rtl/*/tests.mk dv/tests.mk dv/*/tests.mk)
test_names_of = $(foreach test,$1,$(word 1,$(subst :, ,$(test))))
TEST_NAMES := $(call test_names_of,$(TESTS))
FULL_TEST_NAMES := $(call test_names_of,$(TESTS_FULL))
ALL_TEST_NAMES := $(TEST_NAMES) $(FULL_TEST_NAMES)
test_field = $(word $2,$(subst :, ,$(filter $1:%,$(TESTS) $(TESTS_FULL))))
model_key = $(call test_field,$1,2)-$(subst /,_,$(call test_field,$1,3))
MODEL_KEYS := $(sort $(foreach name,$(ALL_TEST_NAMES),$(call model_key,$(name))))
first_test_of = $(firstword $(foreach name,$(ALL_TEST_NAMES),$(if $(filter $1,$(call model_key,$(name))),$(name))))

# Start the longest runs first. They set the critical path of make test and
# make ci, so each begins as soon as its model is built. CPU seconds from make
# ci on two cores: 136, 116, 107, 102, 83, 82, 80, 63, 58, 57, 53, 53, 51, 49.
LONG_TESTS := tb_resets_x4 tb_intx tb_throughput tb_config tb_resets_x8 tb_cover_replay \
              tb_fabric_x4 tb_link_faults tb_fabric_x16 tb_resets tb_port_down_drain_x4 \
              tb_fabric_x8 tb_port_down_drain_granule tb_port_down_drain
longest_first = $(foreach name,$(LONG_TESTS),$(filter $(name),$1)) $(filter-out $(LONG_TESTS),$1)

# Compiler cache for the models, kept in the build folder so that it works
# from an empty HOME and is shared by the mutant copies
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_DIR

# The whole-switch model compiles its evaluation code at -O1, because its
# runs take minutes. The unit models compile at -O0, which builds them three to
# six times faster while each run stays under a minute.
OPTIMIZED_TOPS := pza_tb

# Every model counts lines, branches, cover properties and covergroup bins,
# and each test runs once on it. Its result decides the test stage and its
# data goes to the coverage stage, so no test runs twice. A model build shares
# this make's job slots with the C++ compile it starts.
define model_rule
.PHONY: sim.$1
sim.$1:
	$(JOB_SERVER_PREFIX)@$$(TIMED) scripts/test.sh build $1 $(call test_field,$2,2) $(call test_field,$2,3) \
	  $(if $(filter $(call test_field,$2,2),$(OPTIMIZED_TOPS)),-O1,-O0)
endef

define test_rule
.PHONY: test.$1
test.$1: sim.$(call model_key,$1)
	@$$(TIMED) scripts/test.sh run $1 $(call model_key,$1) $(call test_field,$1,2) $$($1_ARGS)
endef

$(foreach key,$(MODEL_KEYS),$(eval $(call model_rule,$(key),$(call first_test_of,$(key)))))
$(foreach name,$(ALL_TEST_NAMES),$(eval $(call test_rule,$(name))))

require = command -v $1 >/dev/null || { echo "$@: $1 is not installed" >&2; exit 1; }

# Start time of the outermost make, for the stage summaries
ifeq ($(origin START_TIME),undefined)
START_TIME := $(shell date +%s)
endif
export START_TIME
elapsed = $$(($$(date +%s) - $(START_TIME))) s

# Every job of a stage runs in one job server of JOBS slots. make ci puts the
# jobs of all its stages in the same one, so a stage never waits for another.
STAGE_MAKE = $(MAKE) --no-print-directory -k -j$(JOBS)

.PHONY: help ci lint elab test test-full model format format-check venv vectors vectors-check mutants equiv \
        formal coverage clean check-lists stage.lint stage.elab stage.test stage.test-full \
        stage.mutants stage.formal stage.coverage

help:
	@echo "make ci            vectors check, lint, test, elab, formal, coverage and mutants, as CI runs them"
	@echo "make lint          Verilator -Wall and slang on every shipped build"
	@echo "make elab          Yosys elaboration without latches, loops or bad drivers"
	@echo "make test          every registered test (SEED=$(SEED), JOBS=$(JOBS))"
	@echo "make test-full     the full runs of tests that CI runs in a shorter form"
	@echo "make model         rumur on every model/*.m"
	@echo "make format        verible-verilog-format in place over rtl/ and dv/"
	@echo "make format-check  report files that need formatting"
	@echo "make venv          Python environment with cocotbext-pcie in $(VENV)"
	@echo "make vectors       regenerate the reference vectors in dv/tests/cases"
	@echo "make vectors-check compare a fresh run of the vector generator with them"
	@echo "make mutants       every mutant row of dv/mutants.tsv that is not gone against its test, and the proofs of formal/mutants.txt"
	@echo "make equiv         only the proofs of formal/mutants.txt, one after another"
	@echo "make formal        every SymbiYosys task in formal/, and its simulation checkers"
	@echo "make coverage      lines, branches and cover points of the unit and switch tests"
	@echo "make synth         synthesis and timing of DESIGN=$(DESIGN) on ASAP7; for pza_top every unit and the budgets (outside CI)"
	@echo "make synth-all     synthesis and timing of every unit in turn (outside CI)"
	@echo "make synth-sta     timing of the existing netlist of DESIGN=$(DESIGN) (outside CI)"
	@echo "make budget        port budgets in syn/budget.txt from the unit runs under $(BUILD)/syn (outside CI)"
	@echo "make pnr           layout of every unit, or of DESIGN=<block>, and its checks (outside CI)"
	@echo "make budget-modules port budgets of the modules kept in each unit netlist (outside CI)"
	@echo "make gate-reset    any block's synthesized or routed netlist (GATE_DESIGN, SLOT, GATE_STAGE) from unknown state through reset"
	@echo "make gate-unit     the egress unit test on the synthesized netlist (SLOT=5 GATE_STAGE=route: routed)"
	@echo "make gate-top      a switch test with synthesized units in place of their RTL (GATE_TOP_UNITS, GATE_TOP_TEST)"

# The whole-switch models and the Yosys and Verilator reads of pza_top take the
# longest, so their jobs are named first and start first
SWITCH_MODELS := $(addprefix sim.,$(filter pza_tb-%,$(MODEL_KEYS)))
CI_FIRST = $(SWITCH_MODELS) $(filter %.pza_top,$(ELAB_JOBS)) $(filter lint.pza_top%,$(LINT_JOBS))

# Results of earlier runs are removed first, so that a job that never ran
# cannot pass in the summary
test_results = $(addprefix $(BUILD)/test/,$1)
MUTANT_RESULTS = $(BUILD)/mutants/*.verdict $(BUILD)/mutants/*.proof

# Print the time of every stage once all of them have ended, failed or not
ci:
	@rm -rf $(call test_results,$(TEST_NAMES)) $(MUTANT_RESULTS) $(BUILD)/formal/*.result \
	  $(BUILD)/times
	+@status=0; \
	$(STAGE_MAKE) MUTANTS_AFTER="$(SWITCH_MODELS)" $(CI_FIRST) stage.test stage.lint stage.elab \
	  stage.formal stage.coverage stage.mutants vectors-check || status=$$?; \
	$(if $(DRY_RUN),,scripts/times.py || status=1;) \
	exit $$status

lint elab:
	+@$(STAGE_MAKE) stage.$@

test:
	@rm -rf $(call test_results,$(TEST_NAMES))
	+@$(STAGE_MAKE) stage.test

test-full:
	@rm -rf $(call test_results,$(FULL_TEST_NAMES))
	+@$(STAGE_MAKE) stage.test-full

mutants:
	@rm -f $(MUTANT_RESULTS)
	+@$(STAGE_MAKE) stage.mutants

check-lists:
	@[[ -n "$(RTL_LISTS)" ]] || { echo "$@: no file list rtl/*.f" >&2; exit 1; }
	@[[ -z "$(UNLISTED)" ]] || { echo "$@: $(UNLISTED) has no top in BUILDS" >&2; exit 1; }

stage.lint: format-check $(LINT_JOBS)
	@echo "lint: clean, $(elapsed) after the start"

stage.elab: $(ELAB_JOBS)
	@echo "elab: clean, $(elapsed) after the start"

# Summarize a set of tests against the known issues. A test job never fails,
# so the summary always runs and decides.
define summarize_tests
	@[[ $(words $(ALL_TEST_NAMES)) == $(words $(sort $(ALL_TEST_NAMES))) ]] || \
	  { echo "$@: a test name is registered twice" >&2; exit 1; }
	@[[ -n "$1" ]] || { echo "$@: no test is registered" >&2; exit 1; }
	@echo "test: $(words $1) tests on seed $(SEED), every run ended $(elapsed) after the start"
	@scripts/test.sh summary $1
endef

stage.test: $(addprefix test.,$(call longest_first,$(TEST_NAMES)))
	$(call summarize_tests,$(TEST_NAMES))

stage.test-full: export TEST_TIMEOUT ?= 3600
stage.test-full: $(addprefix test.,$(FULL_TEST_NAMES))
	$(call summarize_tests,$(FULL_TEST_NAMES))

# Each model must finish within five minutes on $(JOBS) threads.
model:
	@$(call require,rumur)
	@models="$(wildcard model/*.m)"; [[ -n $$models ]] || { echo "$@: no model/*.m" >&2; exit 1; }; \
	mkdir -p $(BUILD)/model; \
	for model in $$models; do \
	  name=$$(basename $$model .m); \
	  echo "model: $$name"; \
	  rumur --threads $(JOBS) --output $(BUILD)/model/$$name.c $$model; \
	  cc -std=c11 -O2 -mcx16 -pthread -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c; \
	  timeout 300 $(BUILD)/model/$$name; \
	done

SV_FILES = $(shell find rtl $(wildcard dv) -name '*.sv' -o -name '*.svh')

format:
	@$(call require,verible-verilog-format)
	verible-verilog-format --inplace $(FORMAT_FLAGS) $(SV_FILES)

# Verify only, which names every file that needs formatting and changes none
format-check:
	@$(call require,verible-verilog-format)
	@echo "format-check: $(words $(SV_FILES)) files"
	@$(TIMED) verible-verilog-format --inplace --verify $(FORMAT_FLAGS) $(SV_FILES) || \
	  { echo "$@: run make format" >&2; exit 1; }
	@echo "format-check: every file is formatted, $(elapsed) after the start"

# Pinned, because the committed vectors name the cocotbext-pcie version
PYTHON_PACKAGES := cocotbext-pcie==0.2.16 cocotb==2.1.0

venv:
	@$(call require,python3)
	@[[ -x $(VENV)/bin/python ]] || python3 -m venv $(VENV)
	PIP_CACHE_DIR=$(BUILD)/pip-cache $(VENV)/bin/python -m pip install --quiet $(PYTHON_PACKAGES)
	@$(VENV)/bin/python -c "import cocotb, cocotbext.pcie; print('venv: cocotb', cocotb.__version__)"

VECTOR_SCRIPT := dv/scripts/gen_vectors.py
VECTOR_CASES := dv/tests/cases

vectors:
	@[[ -f $(VECTOR_SCRIPT) ]] || { echo "$@: $(VECTOR_SCRIPT) is missing" >&2; exit 1; }
	@[[ -x $(VENV)/bin/python ]] || { echo "$@: no $(VENV), run make venv first" >&2; exit 1; }
	$(VENV)/bin/python $(VECTOR_SCRIPT) --out $(VECTOR_CASES)

# Regenerate into the build folder and compare with the committed vectors
vectors-check:
	@[[ -f $(VECTOR_SCRIPT) ]] || { echo "$@: $(VECTOR_SCRIPT) is missing" >&2; exit 1; }
	@[[ -x $(VENV)/bin/python ]] || { echo "$@: no $(VENV), run make venv first" >&2; exit 1; }
	rm -rf $(BUILD)/vectors
	$(TIMED) $(VENV)/bin/python $(VECTOR_SCRIPT) --out $(BUILD)/vectors
	@for file in $(BUILD)/vectors/*; do \
	  diff -q $$file $(VECTOR_CASES)/$$(basename $$file) >/dev/null || \
	    { echo "$@: $(VECTOR_CASES)/$$(basename $$file) differs from a fresh run, run make vectors" >&2; exit 1; }; \
	done
	@echo "vectors: $$(ls $(BUILD)/vectors | wc -l) files match $(VECTOR_CASES), $(elapsed) after the start"

# Mutant jobs: each row of dv/mutants.tsv that is not retired as gone is
# applied to its own copy of the RTL and run against its test. A row waits for
# its test's model in this tree, so that the copy finds every unchanged object
# file in the compiler cache.
MUTANT_ROWS := $(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ && $$7 != "gone" {print $$1}' dv/mutants.tsv 2>/dev/null)
MUTANT_TESTS := $(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ {print $$1 ":" $$6}' dv/mutants.tsv 2>/dev/null)
mutant_test = $(patsubst $1:%,%,$(filter $1:%,$(MUTANT_TESTS)))

# Each row of formal/mutants.txt also has its proofs run as one job
PROOF_ROWS := $(shell awk '/^[0-9]/ {print $$1}' formal/mutants.txt 2>/dev/null | sort -nu)

MUTANTS_AFTER ?=

# make ci also holds the mutants back until the whole-switch model is built
# (MUTANTS_AFTER). Make starts the jobs that are ready in the order of its
# goals, so the long top-level runs then take the free job slots first.
define mutant_rule
.PHONY: mutant.$1
mutant.$1: $(if $(call test_field,$(call mutant_test,$1),2),sim.$(call model_key,$(call mutant_test,$1))) \
  | $(MUTANTS_AFTER)
	$(JOB_SERVER_PREFIX)@$$(TIMED) scripts/mutants.py job $1
endef

define proof_rule
.PHONY: mutant-proof.$1
mutant-proof.$1: | $(MUTANTS_AFTER)
	@$$(TIMED) scripts/mutants.py prove $1
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_rule,$(row))))
$(foreach row,$(PROOF_ROWS),$(eval $(call proof_rule,$(row))))

# The proofs are named first because each can take minutes on one core
stage.mutants: $(addprefix mutant-proof.,$(PROOF_ROWS)) $(addprefix mutant.,$(MUTANT_ROWS))
	@[[ -f dv/mutants.tsv ]] || { echo "mutants: dv/mutants.tsv is missing" >&2; exit 1; }
	@[[ -n "$(MUTANT_ROWS)" ]] || { echo "mutants: dv/mutants.tsv has no row to run" >&2; exit 1; }
	@[[ -f formal/mutants.txt ]] || { echo "mutants: formal/mutants.txt is missing" >&2; exit 1; }
	@echo "mutants: $(words $(MUTANT_ROWS)) rows and the proofs of $(words $(PROOF_ROWS)) rows ended $(elapsed) after the start"
	@scripts/mutants.py summary

# Prove every row of formal/mutants.txt equivalent from reset, one after another
equiv:
	@$(call require,yosys)
	@$(call require,sby)
	@[[ -f formal/mutants.txt ]] || { echo "$@: formal/mutants.txt is missing" >&2; exit 1; }
	scripts/equiv.py --rows formal/mutants.txt

# Formal jobs: one per task of every harness, each on one core. Every task of a
# harness has the harness's time limit in seconds, and a time-out fails. A
# listed harness that is gone fails in the summary.
FORMAL_HARNESSES := $(sort formal/sched/pza_sched_fair.sby formal/sched/pza_sched_credit.sby \
                      formal/tracker/pza_hotplug_tracker.sby $(wildcard formal/*/*.sby))
FORMAL_LIMIT.pza_sched_fair := 300
FORMAL_LIMIT.pza_sched_credit := 300
FORMAL_LIMIT.pza_hotplug_tracker := 900
FORMAL_LIMIT_DEFAULT := 600
harness_name = $(basename $(notdir $1))

# Ask sby for the tasks only when a formal goal is made, because it takes a
# third of a second per harness
ifneq ($(filter ci formal stage.formal formal.%,$(MAKECMDGOALS)),)
FORMAL_TASKS := $(foreach harness,$(wildcard $(FORMAL_HARNESSES)),$(or $(addprefix \
                  $(harness):,$(shell cd $(dir $(harness)) && sby --dumptasks $(notdir $(harness)) \
                  2>/dev/null)),$(harness):))
endif
task_harness = $(word 1,$(subst :, ,$1))
task_name = $(word 2,$(subst :, ,$1))
task_label = $(call harness_name,$(call task_harness,$1))$(addprefix .,$(call task_name,$1))

define formal_rule
.PHONY: formal.$(call task_label,$1)
formal.$(call task_label,$1):
	@$$(call require,yosys)
	@$$(call require,sby)
	@$$(TIMED) formal/prove.py task $(call task_harness,$1) $(call task_name,$1) --timeout \
	  $(or $(FORMAL_LIMIT.$(call harness_name,$(call task_harness,$1))),$(FORMAL_LIMIT_DEFAULT))
endef

$(foreach task,$(FORMAL_TASKS),$(eval $(call formal_rule,$(task))))
FORMAL_JOBS := $(foreach task,$(FORMAL_TASKS),formal.$(call task_label,$(task)))

formal:
	@rm -f $(BUILD)/formal/*.result
	+@$(STAGE_MAKE) stage.formal

stage.formal: $(FORMAL_JOBS)
	@$(call require,sby)
	@echo "formal: every task ended $(elapsed) after the start"
	@formal/prove.py summary $(FORMAL_HARNESSES)

# Coverage: the unit tests and the switch tests below, which together reach the
# control and path logic at the x16 and x4 straps and the cover points of the
# test plan. Their runs in the test stage are merged, and none runs again.
COVERAGE_SWITCH_TESTS ?= tb_main_x16 tb_main_x4 tb_config tb_surprise_down tb_link_faults \
                         tb_window_move tb_intx tb_routing tb_ordering tb_main_x16_scaled \
                         tb_fabric_x4 tb_fabric_trained_x4 tb_fabric_rate_x16 tb_containment \
                         tb_contain_cut_through tb_broadcast tb_cover_tracker tb_resets \
                         tb_resets_x8 tb_resets_x4 tb_cover_port_down tb_cover_forwarding \
                         tb_corner_errors tb_corner_intx tb_corner_routing tb_corner_ordering \
                         tb_corner_bus_reset tb_cover_replay
COVERAGE_TESTS := $(foreach name,$(TEST_NAMES),$(if $(filter dv/pza_tb.f,$(call test_field,$(name),3)),,\
                    $(name))) $(filter $(TEST_NAMES),$(COVERAGE_SWITCH_TESTS))

coverage:
	@rm -rf $(call test_results,$(COVERAGE_TESTS))
	+@$(STAGE_MAKE) $(filter $(SWITCH_MODELS),$(addprefix sim.,$(foreach name,$(COVERAGE_TESTS),\
	  $(call model_key,$(name))))) stage.coverage

stage.coverage: $(addprefix test.,$(call longest_first,$(COVERAGE_TESTS)))
	@$(call require,verilator_coverage)
	@[[ -z "$(filter-out $(TEST_NAMES),$(COVERAGE_SWITCH_TESTS))" ]] || \
	  { echo "coverage: $(filter-out $(TEST_NAMES),$(COVERAGE_SWITCH_TESTS)) is not a registered test"; \
	    echo "coverage: 0 runs merged, 1 failures"; exit 1; }
	@echo "coverage: every run ended $(elapsed) after the start"
	@$(TIMED) scripts/coverage.py $(COVERAGE_TESTS)

clean:
	rm -rf $(BUILD)

# ============================================================================
# Synthesis and static timing on ASAP7
#
# make synth                    whole switch (pza_top from rtl/pza.f)
# make synth DESIGN=pza_queue   one unit, from its own file list
# Results go to $(BUILD)/syn/<design>/, and syn/report.py prints the summary.
# A slot-parameterized unit at another slot than 0 goes to <design>_slot<slot>.

DESIGN ?= pza_top
SLOT ?= 0
SYN_CORES ?= 2
SYN_WORK = $(abspath $(BUILD)/syn/$(DESIGN)$(if $(filter-out 0,$(SLOT)),_slot$(SLOT)))
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(DESIGN)/base
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(DESIGN)/base
SYN_LOGS = $(SYN_WORK)/logs/asap7/$(DESIGN)/base
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN=$(DESIGN) SLOT=$(SLOT) WORK_HOME=$(SYN_WORK) \
  NUM_CORES=$(SYN_CORES)

# Input bits per copy of clk in syn/sta.tcl, and its steps: the timing summary
# against syn/budget.txt and the port timing for make budget
SYN_PART_BITS ?= 200
SYN_STA_STEPS ?= summary ports
SYN_STA = /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. Peak memory: %MKB.' \
  env STA_PART_BITS=$(SYN_PART_BITS) STA_STEPS="$(SYN_STA_STEPS)" $(SYN_FLOW) run \
  RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=sta
SYN_STA_REPORTS = $(if $(filter summary,$(SYN_STA_STEPS)),$(SYN_REPORTS)/sta_summary.rpt) \
  $(if $(filter ports,$(SYN_STA_STEPS)),$(SYN_REPORTS)/sta_ports.rpt)
SYN_STA_REPORT = $(if $(filter summary,$(SYN_STA_STEPS)),python3 syn/report.py $(SYN_REPORTS), \
  python3 syn/report.py --ports $(SYN_REPORTS))

.PHONY: synth synth-report synth-sta synth-all

# The whole switch does not fit the build machine's memory in one timing run,
# so make synth of pza_top synthesizes every unit with its port timing, joins
# that into the budgets and times every unit again against them.
synth:
ifeq ($(DESIGN),pza_top)
	@echo "synth: every unit of pza_top, up to $(SYN_JOBS) at a time in $(SYN_MEMORY) GB"
	+@$(MAKE) --no-print-directory synth-all SYN_STA_STEPS=ports
	+@$(MAKE) --no-print-directory budget | tee $(BUILD)/syn/budget.log
	+@$(MAKE) --no-print-directory synth-all SYNTH_STEP=synth-sta SYN_STA_STEPS=summary
	@python3 syn/report.py --units $(BUILD)/syn $(SYNTH_UNITS)
	@grep '^budget: worst' $(BUILD)/syn/budget.log
	@echo "synth: done in $$(($$(date +%s) - $(SYN_STARTED))) s"
else
	@$(call require,yosys)
	@$(call require,openroad)
	@echo "synth: $(DESIGN) in $(SYN_WORK)"
	@rm -f $(SYN_STA_REPORTS)
	$(SYN_FLOW) synth
	@echo "synth: timing $(DESIGN) at the WC and BC corners"
	$(SYN_STA)
	@$(SYN_STA_REPORT)
endif

synth-report:
	@python3 syn/report.py $(SYN_REPORTS)

# Time a netlist that is already synthesized, without running synthesis again
synth-sta:
	@$(call require,openroad)
	@[[ -f $(SYN_RESULTS)/1_synth.odb ]] || { echo "synth-sta: $(SYN_RESULTS)/1_synth.odb is missing" >&2; exit 1; }
	@echo "synth-sta: timing $(DESIGN) at the WC and BC corners"
	@rm -f $(SYN_STA_REPORTS)
	cp syn/pza.sdc $(SYN_RESULTS)/1_2_yosys.sdc
	$(SYN_STA)
	@$(SYN_STA_REPORT)

# Every distinct unit, longest synthesis first. A slot-parameterized unit is taken at
# slot 0 (upstream, x16), 1 (downstream x16), 3 (x8) and 5 (x4), and the slots
# left out share the build of the slot before them. The lane map has no clock
# and sits in the glue logic of pza_top.
SYNTH_UNITS ?= pza_ingress:0 pza_ingress:1 pza_link:0 pza_link:1 pza_hotplug pza_ingress:3 \
               pza_link:3 pza_xbar pza_ingress:5 pza_egress:0 pza_egress:1 pza_queue:0 \
               pza_queue:1 pza_sched pza_mgmt pza_link:5 pza_bank_pool pza_queue:3 \
               pza_egress:3 pza_queue:5 pza_cfg pza_egress:5 pza_rx_align
SYNTH_STEP ?= synth

# Unit runs side by side, each holding GB of memory for its largest step.
# Timing takes about 6 kB a cell (5.45 GB for a 969,843-cell ingress), more
# than synthesis, and a run not listed holds 1 GB.
SYN_JOBS ?= 4
ifndef SYN_MEMORY
  SYN_MEMORY := $(shell awk '$$1 == "MemAvailable:" {print int($$2 / 1048576) - 2}' /proc/meminfo)
endif
SYN_GB.pza_ingress.0 = 3
SYN_GB.pza_ingress.1 = 3
SYN_GB.pza_ingress.3 = 2
SYN_GB.pza_hotplug.0 = 3
SYN_GB.pza_bank_pool.0 = 2
SYN_GB.pza_link.0 = 2
SYN_GB.pza_link.1 = 2
SYN_TOKENS = $(abspath $(BUILD)/syn/memory)
ifndef SYN_STARTED
  SYN_STARTED := $(shell date +%s)
endif
export SYN_MEMORY SYN_STARTED

# Take the memory of one run as that many locked token files, all of them or
# none under one guard lock, so that two runs never hold part of it each. The
# locks go with the recipe's shell when it ends, even on a kill.
syn_reserve = exec {guard}>$(SYN_TOKENS)/guard; \
  while :; do \
    flock $$guard; \
    held=(); \
    for ((token = 0; token < $(SYN_MEMORY) && $${\#held[@]} < need; token++)); do \
      exec {lock}>$(SYN_TOKENS)/$$token; \
      if flock -n $$lock; then held+=($$lock); else exec {lock}>&-; fi; \
    done; \
    (( $${\#held[@]} == need )) && break; \
    for lock in "$${held[@]}"; do exec {lock}>&-; done; \
    flock -u $$guard; \
    sleep 5; \
  done; \
  flock -u $$guard

synth-all:
	@[[ $(SYN_MEMORY) -ge 1 ]] || { echo "synth-all: SYN_MEMORY=$(SYN_MEMORY) GB is too little" >&2; exit 1; }
	@mkdir -p $(SYN_TOKENS)
	@rm -f $(BUILD)/syn/*.$(SYNTH_STEP).done
	+@$(MAKE) --no-print-directory -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(SYN_JOBS)) \
	  $(foreach entry,$(SYNTH_UNITS),synth-unit.$(subst :,.,$(if $(findstring :,$(entry)),$(entry),$(entry):0)))

synth-unit.%:
	@mkdir -p $(SYN_TOKENS)
	@unit=$(basename $*); slot=$(subst .,,$(suffix $*)); \
	suffix=; ((slot == 0)) || suffix=_slot$$slot; \
	log=$(BUILD)/syn/$$unit$$suffix.$(SYNTH_STEP).log; \
	need=$(or $(SYN_GB.$*),1); ((need <= $(SYN_MEMORY))) || need=$(SYN_MEMORY); \
	$(syn_reserve); \
	echo "synth-all: $(SYNTH_STEP) $$unit slot $$slot started with $$need GB, log in $$log"; \
	start=$$(date +%s); \
	if $(MAKE) --no-print-directory $(SYNTH_STEP) DESIGN=$$unit SLOT=$$slot >$$log 2>&1; then \
	  touch $(BUILD)/syn/$$unit$$suffix.$(SYNTH_STEP).done; \
	  echo "synth-all: $$unit slot $$slot done in $$(($$(date +%s) - start)) s," \
	    "$$(ls $(BUILD)/syn/*.$(SYNTH_STEP).done | wc -l) of $(words $(SYNTH_UNITS)) units," \
	    "$$(grep -o 'Peak memory: [0-9]*' $$log | awk '{if ($$3 > peak) peak = $$3} END {printf "%.1f", peak / 1048576}') GB at peak"; \
	  grep -E '^design |^  clk |^ports: ' $$log | sed 's/^/  /' || true; \
	else \
	  echo "synth-all: $$unit slot $$slot FAIL after $$(($$(date +%s) - start)) s" >&2; \
	  tail -n 5 $$log | sed 's/^/  /' >&2; \
	  exit 1; \
	fi

# ============================================================================
# Port budgets
#
# make budget   rewrites syn/budget.txt from the port timing of every unit run
# under $(BUILD)/syn and the connections of pza_top, read with the units as
# blackboxes. Every unit must have been timed (make synth or make synth-sta),
# unless BUDGET_PARTIAL=1, which leaves the ports next to an untimed unit on
# the half-cycle split and names that unit in the table.
#
# make budget-modules DESIGN=pza_cfg   times the modules kept in the netlist of
# one unit against the unit's rows and renews the module rows of the table,
# for the modules that are laid out alone. Without DESIGN it does so for every
# unit netlist under $(BUILD)/syn. The unit rows are kept as they are.

BUDGET_UNITS = pza_link pza_rx_align pza_ingress pza_queue pza_egress pza_sched pza_xbar \
               pza_cfg pza_hotplug pza_mgmt pza_bank_pool
BUDGET_PORTS = $(wildcard $(BUILD)/syn/*/reports/asap7/*/base/sta_ports.rpt)
BUDGET_MODULES = $(abspath $(wildcard $(BUILD)/syn/*/reports/asap7/*/base/sta_modules.rpt))

# The bank pool is left out, because OpenSTA does not finish seeding the
# arrivals of its 95,472 input bits
BUDGET_MODULE_UNITS = $(filter-out pza_bank_pool,$(BUDGET_UNITS))

.PHONY: budget budget-modules
budget:
	@$(call require,yosys)
	@mkdir -p $(BUILD)/budget
	@echo "budget: reading the connections of pza_top"
	@yosys -q -l $(BUILD)/budget/connect.log -p "read_slang -f rtl/pza.f --top pza_top \
	  -I rtl -I include $(addprefix --blackboxed-module ,$(BUDGET_UNITS)); \
	  hierarchy -top pza_top; proc; opt_clean; write_json $(BUILD)/budget/pza_top.json"
	@python3 syn/budget.py --top $(BUILD)/budget/pza_top.json --output syn/budget.txt \
	  $(if $(BUDGET_PARTIAL),--partial) $(addprefix --modules ,$(BUDGET_MODULES)) \
	  $(or $(BUDGET_PORTS),$(error budget: no unit has been timed under $(BUILD)/syn))

budget-modules:
ifeq ($(DESIGN),pza_top)
	@found=0; \
	for results in $(BUILD)/syn/*/results/asap7/*/base/1_2_yosys.v; do \
	  [[ -f $$results ]] || continue; \
	  unit=$$(basename $$(dirname $$(dirname $$results))); \
	  [[ " $(BUDGET_MODULE_UNITS) " == *" $$unit "* ]] || continue; \
	  folder=$$(basename $$(dirname $$(dirname $$(dirname $$(dirname $$(dirname $$results)))))); \
	  slot=0; [[ $$folder == *_slot* ]] && slot=$${folder##*_slot}; \
	  found=1; \
	  $(MAKE) --no-print-directory budget-modules DESIGN=$$unit SLOT=$$slot || exit 1; \
	done; \
	((found)) || { echo "budget-modules: no unit netlist under $(BUILD)/syn" >&2; exit 1; }
else
	@$(call require,openroad)
	@$(call require,yosys)
	@[[ " $(BUDGET_MODULE_UNITS) " == *" $(DESIGN) "* ]] || \
	  { echo "budget-modules: $(DESIGN) is not a unit whose modules can be timed" >&2; exit 1; }
	@[[ -f $(SYN_RESULTS)/1_2_yosys.v ]] || \
	  { echo "budget-modules: $(SYN_RESULTS)/1_2_yosys.v is missing, run make synth" >&2; exit 1; }
	@echo "budget-modules: timing the modules of $(DESIGN) slot $(SLOT) against syn/budget.txt"
	@rm -f $(SYN_REPORTS)/sta_modules.rpt
	cp syn/pza.sdc $(SYN_RESULTS)/1_2_yosys.sdc
	$(SYN_FLOW) OPENROAD_HIERARCHICAL=1 run RUN_SCRIPT=$(abspath syn/modules.tcl) \
	  RUN_LOG_NAME_STEM=modules
	@python3 syn/budget.py --keep-units --output syn/budget.txt \
	  $(addprefix --modules ,$(SYN_REPORTS)/sta_modules.rpt \
	    $(filter-out $(SYN_REPORTS)/sta_modules.rpt,$(BUDGET_MODULES)))
endif

# ============================================================================
# Layout on ASAP7
#
# make pnr                                   every block of PNR_BLOCKS, and the summary
# make pnr DESIGN=pza_egress SLOT=5          one unit through detailed route
# make pnr DESIGN=pza_sched_egress SLOT=3    one module of a unit, for one port
# The stock flow runs from the synthesis of make synth, with the same
# configuration and constraints, and syn/route_check.tcl times the routed block
# at both corners and checks its wires.

# Refuse a block past 40,000 cells before floorplan. Such a unit is laid out
# module by module or at a narrow slot instead, because detailed route already
# takes 6.3 GB for the 19,286 cells of the egress at slot 5.
PNR_CELL_LIMIT ?= 40000

# Time the checks of the routed block the way the flow times its own steps,
# because the flow's run target does not
PNR_TIME = /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'

# Lay out the switch unit by unit. Each entry is a unit and its slot, and the
# list holds every unit at every slot width.
PNR_BLOCKS ?= pza_rx_align pza_egress:5 pza_egress:3 pza_egress:1 pza_egress:0 pza_cfg \
              pza_mgmt pza_sched pza_queue:5 pza_queue:3 pza_queue:1 pza_queue:0 pza_xbar \
              pza_link:5 pza_link:3 pza_link:1 pza_link:0 pza_hotplug pza_bank_pool \
              pza_ingress:5 pza_ingress:3 pza_ingress:1 pza_ingress:0
PNR_JOBS ?= 1
PNR_RUNS = $(BUILD)/pnr
PNR_TARGETS = $(addprefix pnr-block.,$(subst :,.,$(PNR_BLOCKS)))

.PHONY: pnr pnr-report pnr-all
ifeq ($(DESIGN),pza_top)
pnr: pnr-all
pnr-report:
	@python3 syn/report.py --blocks $(PNR_RUNS) $(PNR_BLOCKS)
else
pnr:
	@$(call require,yosys)
	@$(call require,openroad)
	@echo "pnr: $(DESIGN) slot $(SLOT) in $(SYN_WORK)"
	@rm -f $(SYN_REPORTS)/route_summary.rpt
	$(SYN_FLOW) synth
	@cells=$$(awk '/design hierarchy/ {found = 1} found && $$3 == "$(DESIGN)" {print $$1; exit}' \
	  $(SYN_REPORTS)/synth_stat.txt); \
	[[ -n $$cells ]] || cells=$$(awk '$$0 == "=== $(DESIGN) ===" {found = 1} \
	  found && $$NF == "cells" {print $$1; exit}' $(SYN_REPORTS)/synth_stat.txt); \
	[[ -n $$cells ]] || { echo "pnr: no cell count in $(SYN_REPORTS)/synth_stat.txt" >&2; exit 1; }; \
	echo "pnr: $$cells cells after synthesis"; \
	(( cells <= $(PNR_CELL_LIMIT) )) || { echo "pnr: $(DESIGN) has $$cells cells, over" \
	  "PNR_CELL_LIMIT=$(PNR_CELL_LIMIT)" >&2; exit 1; }
	@echo "pnr: floorplan, placement, clock tree, global and detailed route"
	$(SYN_FLOW) route
	@echo "pnr: checking wires, rules and timing at the WC and BC corners"
	$(PNR_TIME) -o $(SYN_LOGS)/route_check.time \
	  env $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/route_check.tcl) RUN_LOG_NAME_STEM=route_check
	@cat $(SYN_LOGS)/route_check.time >> $(SYN_LOGS)/route_check.log
	@status=0; python3 syn/report.py --layout $(SYN_REPORTS) $(SYN_LOGS) || status=1; \
	$(MAKE) --no-print-directory gate-reset GATE_DESIGN=$(DESIGN) SLOT=$(SLOT) GATE_STAGE=route || \
	  { echo "pnr: FAIL gate-reset of the routed netlist"; status=1; }; \
	exit $$status

pnr-report:
	@python3 syn/report.py --layout $(SYN_REPORTS) $(SYN_LOGS)
endif

# Run every block even after a failure, then judge them all from their status
# files, so that a block that did not finish counts as failed
pnr-all:
	@mkdir -p $(PNR_RUNS)
	@rm -f $(addsuffix .status,$(addprefix $(PNR_RUNS)/,$(subst :,.,$(PNR_BLOCKS))))
	@echo "pnr: $(words $(PNR_BLOCKS)) blocks, $(PNR_JOBS) at a time, logs in $(PNR_RUNS)"
	+@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_TARGETS) || true
	@python3 syn/report.py --blocks $(PNR_RUNS) $(PNR_BLOCKS)

# Lay out one block and check its routed netlist through reset from unknown
# state, with one status line for the summary
pnr-block.%:
	@entry=$*; design=$${entry%.*}; slot=$${entry##*.}; [[ $$entry == *.* ]] || slot=0; \
	log=$(PNR_RUNS)/$*.log; \
	echo "pnr: $$design slot $$slot, log in $$log"; start=$$(date +%s); \
	if $(MAKE) --no-print-directory pnr DESIGN=$$design SLOT=$$slot >$$log 2>&1; then \
	  verdict=pass; \
	else \
	  verdict="fail, $$(grep -E '^(report|pnr|gate-reset): .*(FAIL|over|missing)' $$log | \
	    sed 's/^[a-z-]*: //' | paste -sd ';' - || true)"; \
	  [[ $$verdict != "fail, " ]] || verdict="fail, no verdict in the log"; \
	fi; \
	echo "$$verdict" > $(PNR_RUNS)/$*.status; \
	echo "pnr: $$design slot $$slot $$verdict after $$(( $$(date +%s) - start )) s"

# ============================================================================
# Gate-level simulation
#
# make gate-reset                                 synthesized netlist of pza_egress
# make gate-reset GATE_DESIGN=pza_cfg_bridge SLOT=1  any block that make pnr lays out
# make gate-reset SLOT=5 GATE_STAGE=route         routed netlist, after make pnr
# The netlist starts from unknown state with the ASAP7 cell and macro models.
# syn/gate/reset_bench.py writes its bench from the netlist's port list, and
# every output not listed as data in syn/gate/data_outputs.txt must be known in
# reset and for 32 idle cycles after it. A block with a bench of its own in
# syn/ runs that bench as well.

GATE_STAGE ?= synth
GATE_NETLIST.synth = 1_2_yosys.v
GATE_NETLIST.route = 5_route.v
GATE_DESIGN ?= pza_egress
GATE_BENCH = syn/$(GATE_DESIGN)_gate_tb.sv
GATE_TABLE = syn/gate/data_outputs.txt
GATE_RTL = $(firstword $(wildcard rtl/*/$(GATE_DESIGN).sv rtl/$(GATE_DESIGN).sv))

# Offer the packages of the block's unit to the written bench, for the struct
# fields of the table, and give a bench in syn/ the unit package it imports
GATE_UNIT_PACKAGES = rtl/pza_pkg.sv \
                     $(filter-out rtl/pza_pkg.sv,$(wildcard $(dir $(GATE_RTL))*_pkg.sv))
GATE_PACKAGES.pza_mgmt_counters = rtl/mgmt/pza_mgmt_pkg.sv
GATE_PACKAGES = rtl/pza_pkg.sv $(GATE_PACKAGES.$(GATE_DESIGN))
GATE_RUN = $(BUILD)/gate/$(GATE_DESIGN)_slot$(SLOT)_$(GATE_STAGE)
ASAP7_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                     $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MODELS = $(ASAP7_CELL_MODELS) $(shell cat rtl/lib/asap7/models.f)

.PHONY: gate-reset
gate-reset: DESIGN = $(GATE_DESIGN)
gate-reset:
	@$(call require,iverilog)
	@$(call require,python3)
	@[[ -n "$(GATE_RTL)" ]] || { echo "gate-reset: no RTL module $(GATE_DESIGN) under rtl/" >&2; exit 1; }
	@[[ -n "$(GATE_NETLIST.$(GATE_STAGE))" ]] || \
	  { echo "gate-reset: GATE_STAGE must be synth or route" >&2; exit 1; }
ifeq ($(GATE_STAGE),synth)
	@$(call require,yosys)
	$(SYN_FLOW) synth
endif
	@[[ -f $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE)) ]] || \
	  { echo "gate-reset: $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE)) is missing, run make pnr first" >&2; \
	    exit 1; }
	@rm -rf $(GATE_RUN)
	@mkdir -p $(GATE_RUN)
	@echo "gate-reset: writing the bench of $(GATE_DESIGN) from $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE))"
	@python3 syn/gate/reset_bench.py --netlist $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE)) \
	  --top $(GATE_DESIGN) --rtl $(GATE_RTL) --table $(GATE_TABLE) \
	  $(addprefix --package ,$(GATE_UNIT_PACKAGES)) --output $(GATE_RUN)/gate_reset_tb.sv \
	  --package-list $(GATE_RUN)/packages.f
	@echo "gate-reset: compiling the written bench"
	@iverilog -g2012 -gno-specify -s gate_reset_tb -o $(GATE_RUN)/gate_reset_tb.vvp \
	  -c $(GATE_RUN)/packages.f $(GATE_MODELS) $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE)) \
	  $(GATE_RUN)/gate_reset_tb.sv > $(GATE_RUN)/compile.log 2>&1 || \
	  { grep -v ': sorry: ifnone' $(GATE_RUN)/compile.log | tail -n 20; \
	    echo "gate-reset: FAIL compiling the written bench" >&2; exit 1; }
	@echo "gate-reset: running the written bench"
	@vvp -n $(GATE_RUN)/gate_reset_tb.vvp | tee $(GATE_RUN)/gate_reset_tb.log || true
	@if [[ -f $(GATE_BENCH) ]]; then \
	  echo "gate-reset: compiling $(GATE_BENCH)"; \
	  iverilog -g2012 -gno-specify -s $(GATE_DESIGN)_gate_tb -o $(GATE_RUN)/gate_tb.vvp \
	    $(if $(filter pza_egress,$(GATE_DESIGN)),-P$(GATE_DESIGN)_gate_tb.SLOT=$(SLOT)) \
	    $(GATE_PACKAGES) $(GATE_MODELS) $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE)) $(GATE_BENCH) \
	    > $(GATE_RUN)/compile_gate_tb.log 2>&1 || \
	    { grep -v ': sorry: ifnone' $(GATE_RUN)/compile_gate_tb.log | tail -n 20; \
	      echo "gate-reset: FAIL compiling $(GATE_BENCH)" >&2; exit 1; }; \
	  echo "gate-reset: running $(GATE_BENCH)"; \
	  vvp -n $(GATE_RUN)/gate_tb.vvp | tee $(GATE_RUN)/gate_tb.log || true; \
	fi
	@failed=0; \
	grep -q '^PASS' $(GATE_RUN)/gate_reset_tb.log || \
	  { echo "gate-reset: FAIL the written bench of $(GATE_DESIGN)" >&2; failed=1; }; \
	if [[ -f $(GATE_BENCH) ]]; then \
	  grep -q '^PASS' $(GATE_RUN)/gate_tb.log || { echo "gate-reset: FAIL $(GATE_BENCH)" >&2; failed=1; }; \
	fi; \
	((failed == 0)) || exit 1; \
	echo "gate-reset: PASS $(GATE_DESIGN) slot $(SLOT) $(GATE_STAGE)"

# make gate-unit                         synthesized slot 0 netlist of pza_egress
# make gate-unit SLOT=5 GATE_STAGE=route  routed netlist, after make pnr
# The egress unit test runs on the netlist in Verilator with the ASAP7 cell
# models, with only the benches whose slot builds the netlist's logic. The
# netlist has no SLOT parameter, so the bench's parameter pin is left unmatched
# (PINNOTFOUND).
GATE_UNIT_DIR = $(BUILD)/gate/egress_unit_slot$(SLOT)_$(GATE_STAGE)

.PHONY: gate-unit
gate-unit: DESIGN = pza_egress
gate-unit:
	@$(call require,verilator)
	@[[ -n "$(GATE_NETLIST.$(GATE_STAGE))" ]] || { echo "gate-unit: GATE_STAGE must be synth or route" >&2; exit 1; }
ifeq ($(GATE_STAGE),synth)
	@$(call require,yosys)
	$(SYN_FLOW) synth
endif
	@[[ -f $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE)) ]] || \
	  { echo "gate-unit: $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE)) is missing, run make pnr first" >&2; exit 1; }
	@echo "gate-unit: verilating $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE)) with the egress unit test"
	@rm -rf $(GATE_UNIT_DIR)
	@mkdir -p $(GATE_UNIT_DIR)
	verilator --cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
	  --x-assign unique --x-initial unique --Mdir $(GATE_UNIT_DIR) \
	  --top-module pza_egress_tb -GNETLIST_SLOT=$(SLOT) rtl/pza_pkg.sv $(ASAP7_CELL_MODELS) \
	  $(SYN_RESULTS)/$(GATE_NETLIST.$(GATE_STAGE)) dv/unit/egress/pza_egress_bench.sv \
	  dv/unit/egress/pza_egress_tb.sv > $(GATE_UNIT_DIR)/build.log 2>&1 || \
	  { tail -n 20 $(GATE_UNIT_DIR)/build.log; echo "gate-unit: FAIL verilating" >&2; exit 1; }
	@echo "gate-unit: compiling"
	make --no-print-directory -j $(BUILD_JOBS) -C $(GATE_UNIT_DIR) \
	  -f Vpza_egress_tb.mk OPT_FAST=-O0 OPT_SLOW=-O0 >> $(GATE_UNIT_DIR)/build.log 2>&1 || \
	  { tail -n 20 $(GATE_UNIT_DIR)/build.log; echo "gate-unit: FAIL compiling" >&2; exit 1; }
	@echo "gate-unit: running"
	@$(GATE_UNIT_DIR)/Vpza_egress_tb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  | tee $(GATE_UNIT_DIR)/run.log
	@grep -q '^PASS' $(GATE_UNIT_DIR)/run.log

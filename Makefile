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
                pza_ram_2p:1024:12 pza_ram_2p:128:320 pza_ram_2p:128:2048
ASAP7_LIBERTY := $(foreach macro,fakeram7_64x256 fakeram7_256x256 fakeregfile_32x46 \
                   fakeregfile_64x64 fakeregfile_128x64,$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
shape_field = $(word $2,$(subst :, ,$1))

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

# A model build shares this make's job slots with the C++ compile it starts
define model_rule
.PHONY: sim.$1
sim.$1:
	+@scripts/test.sh build $1 $(call test_field,$2,2) $(call test_field,$2,3)
endef

define test_rule
.PHONY: test.$1
test.$1: sim.$(call model_key,$1)
	@scripts/test.sh run $1 $(call model_key,$1) $(call test_field,$1,2) $$($1_ARGS)
endef

$(foreach key,$(MODEL_KEYS),$(eval $(call model_rule,$(key),$(call first_test_of,$(key)))))
$(foreach name,$(ALL_TEST_NAMES),$(eval $(call test_rule,$(name))))

require = command -v $1 >/dev/null || { echo "$@: $1 is not installed" >&2; exit 1; }

.PHONY: help ci lint elab test test-full model format format-check venv vectors vectors-check mutants equiv \
        formal coverage clean check-lists

help:
	@echo "make ci            vectors check, lint, test and elab, as CI runs them"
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
	@echo "make mutants       run every assigned mutant of dv/mutants.tsv against its test"
	@echo "make equiv         prove the mutants of formal/mutants.txt equivalent (outside CI)"
	@echo "make formal        every SymbiYosys harness in formal/, and its simulation checkers"
	@echo "make coverage      line and branch coverage of the unit tests (outside CI)"
	@echo "make synth         synthesis and timing of DESIGN=$(DESIGN) on ASAP7 (outside CI)"
	@echo "make synth-all     synthesis and timing of every unit in turn (outside CI)"

ci: vectors-check lint test elab mutants

check-lists:
	@[[ -n "$(RTL_LISTS)" ]] || { echo "$@: no file list rtl/*.f" >&2; exit 1; }
	@[[ -z "$(UNLISTED)" ]] || { echo "$@: $(UNLISTED) has no top in BUILDS" >&2; exit 1; }

lint: check-lists
	@$(call require,verilator)
	@$(call require,slang)
	@$(foreach build,$(BUILDS),scripts/lint.sh $(call list_of,$(build)) \
	  $(call top_of,$(build)) "$(CHECKERS.$(call list_of,$(build)))" &&) true
	@$(foreach shape,$(ASAP7_SHAPES),scripts/lint.sh rtl/lib.f $(call shape_field,$(shape),1) "" \
	  $(ASAP7_DEFINES) -GWIDTH=$(call shape_field,$(shape),2) \
	  -GDEPTH=$(call shape_field,$(shape),3) &&) true
	@echo "lint: clean"

elab: check-lists
	@$(call require,yosys)
	@$(foreach build,$(BUILDS),scripts/elab.sh $(call list_of,$(build)) $(call top_of,$(build)) \
	  $(BUILD)/elab/$(call top_of,$(build)).log &&) true
	@$(foreach shape,$(ASAP7_SHAPES),scripts/elab.sh rtl/lib.f $(call shape_field,$(shape),1) \
	  $(BUILD)/elab/asap7_$(subst :,_,$(shape)).log -DPZA_ASAP7 \
	  -G WIDTH=$(call shape_field,$(shape),2) -G DEPTH=$(call shape_field,$(shape),3) \
	  $(ASAP7_LIBERTY) &&) true
	@echo "elab: clean"

# Run a set of tests and summarize them against the known issues
define run_tests
	@$(call require,verilator)
	@[[ $(words $(ALL_TEST_NAMES)) == $(words $(sort $(ALL_TEST_NAMES))) ]] || \
	  { echo "$@: a test name is registered twice" >&2; exit 1; }
	@[[ -n "$1" ]] || { echo "$@: no test is registered" >&2; exit 1; }
	@echo "$@: $(words $1) tests, seed $(SEED)"
	@rm -rf $(addprefix $(BUILD)/test/,$1)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test.,$1)
	@scripts/test.sh summary $1
endef

test:
	$(call run_tests,$(TEST_NAMES))

test-full:
	$(call run_tests,$(FULL_TEST_NAMES))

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

format-check:
	@$(call require,verible-verilog-format)
	@verible-verilog-format --inplace --verify $(FORMAT_FLAGS) $(SV_FILES) || \
	  { echo "$@: run make format" >&2; exit 1; }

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
	$(VENV)/bin/python $(VECTOR_SCRIPT) --out $(BUILD)/vectors
	@for file in $(BUILD)/vectors/*; do \
	  diff -q $$file $(VECTOR_CASES)/$$(basename $$file) >/dev/null || \
	    { echo "$@: $(VECTOR_CASES)/$$(basename $$file) differs from a fresh run, run make vectors" >&2; exit 1; }; \
	done
	@echo "vectors: $$(ls $(BUILD)/vectors | wc -l) files match $(VECTOR_CASES)"

# Apply every assigned mutant in dv/mutants.tsv to a copy and run its test
mutants:
	@[[ -f dv/mutants.tsv ]] || { echo "$@: dv/mutants.tsv is missing" >&2; exit 1; }
	python3 scripts/mutants.py all

# Prove the surviving mutants of formal/mutants.txt equivalent from reset
equiv:
	@$(call require,yosys)
	@$(call require,sby)
	@[[ -f formal/mutants.txt ]] || { echo "$@: formal/mutants.txt is missing" >&2; exit 1; }
	scripts/equiv.py --rows formal/mutants.txt

# Every harness must pass; a listed one that is gone fails
FORMAL_HARNESSES := formal/sched/pza_sched_fair.sby formal/sched/pza_sched_credit.sby \
                    formal/tracker/pza_hotplug_tracker.sby

formal:
	@$(call require,yosys)
	@$(call require,sby)
	formal/prove.py --jobs $(JOBS) $(sort $(FORMAL_HARNESSES) $(wildcard formal/*/*.sby))

# Line and branch coverage of the unit tests, and of the switch tests named in
# COVERAGE_SWITCH_TESTS, which build the whole-switch model
COVERAGE_SWITCH_TESTS ?=
COVERAGE_TESTS ?= $(foreach name,$(TEST_NAMES),$(if $(filter dv/pza_tb.f,$(call test_field,$(name),3)),,$(name))) \
                  $(COVERAGE_SWITCH_TESTS)
define newline


endef

coverage:
	@$(call require,verilator)
	@$(call require,verilator_coverage)
	@: $(shell mkdir -p $(BUILD)/coverage)$(file >$(BUILD)/coverage/tests.txt,$(foreach name,$(COVERAGE_TESTS),$(name) $(call test_field,$(name),2) $(call test_field,$(name),3) $($(name)_ARGS)$(newline)))
	scripts/coverage.py --jobs $(JOBS) --build-jobs $(BUILD_JOBS) --seed $(SEED) $(BUILD)/coverage/tests.txt

clean:
	rm -rf $(BUILD)

# ============================================================================
# Synthesis and static timing on ASAP7
#
# make synth                    whole switch (pza_top from rtl/pza.f)
# make synth DESIGN=pza_queue   one unit, from its own file list
# Results go to $(BUILD)/syn/<design>/, and syn/report.py prints the summary.

DESIGN ?= pza_top
SYN_CORES ?= 3
SYN_WORK = $(abspath $(BUILD)/syn/$(DESIGN))
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(DESIGN)/base
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN=$(DESIGN) WORK_HOME=$(SYN_WORK) \
  NUM_CORES=$(SYN_CORES)

# Time the synthesized netlist at every corner, one summary line per fact
define SYN_STA_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_2_yosys.sdc
set reports $$::env(REPORTS_DIR)
file delete $$reports/sta_summary.rpt

# Name the clock and start point of a path end, in picoseconds
proc clock_of {end} {
  set clock [$$end target_clk]
  if {$$clock == "NULL"} {
    return none
  }
  return [get_name $$clock]
}
proc path_line {corner end} {
  set start [lindex [[$$end path] pins] end]
  return [format "path %s %s %.1f %s %s" $$corner [clock_of $$end] \
    [expr {[$$end slack] * 1e12}] [get_full_name $$start] [get_full_name [$$end pin]]]
}
proc worst_by_clock {ends clock} {
  foreach end $$ends {
    if {[clock_of $$end] == $$clock} {
      return [format %.1f [expr {[$$end slack] * 1e12}]]
    }
  }
  return none
}

# Count cells and macros
set instances [[ord::get_db_block] getInsts]
set macros 0
foreach instance $$instances {
  if {[[$$instance getMaster] isBlock]} {
    incr macros
  }
}
set summary [open $$reports/sta_summary.rpt.part w]
puts $$summary "design $$::env(DESIGN_NAME)"
puts $$summary "cells [llength $$instances]"
puts $$summary "macros $$macros"
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $$clock]
}
puts $$summary "clocks $$clocks"

# Count cells and find the worst register setup slack, in ps, under each submodule
proc submodule_of {name} {
  set name [string map {\\ {}} $$name]
  set parts [split $$name /]
  if {[llength $$parts] < 2} {
    return (top)
  }
  return [lindex $$parts 0]
}
array set submodule_cells {}
foreach instance $$instances {
  set submodule [submodule_of [$$instance getName]]
  if {![info exists submodule_cells($$submodule)]} {
    set submodule_cells($$submodule) 0
  }
  incr submodule_cells($$submodule)
}
array set submodule_slack {}
foreach pin [all_registers -edge_triggered -data_pins] {
  set slack [get_property $$pin slack_max]
  if {$$slack == "INF" || $$slack == ""} {
    continue
  }
  set submodule [submodule_of [file dirname [get_full_name $$pin]]]
  if {![info exists submodule_slack($$submodule)] || $$slack < $$submodule_slack($$submodule)} {
    set submodule_slack($$submodule) $$slack
  }
}
foreach submodule [lsort [array names submodule_cells]] {
  set slack none
  if {[info exists submodule_slack($$submodule)]} {
    set slack [format %.1f $$submodule_slack($$submodule)]
  }
  puts $$summary "submodule $$submodule $$submodule_cells($$submodule) $$slack"
}

# List the worst setup paths per clock and corner. A search frees the path
# ends of the one before it, so each list is used up before the next search.
foreach corner $$::env(CORNERS) {
  set ends [find_timing_paths -path_delay max -corner $$corner -sort_by_slack \
    -group_path_count 20 -endpoint_path_count 1]
  foreach clock $$clocks {
    puts $$summary "slack $$corner $$clock [worst_by_clock $$ends $$clock]"
  }
  foreach end $$ends {
    puts $$summary [path_line $$corner $$end]
  }
  set ends [find_timing_paths -path_delay max -corner $$corner -sort_by_slack \
    -from [all_registers] -to [all_registers] -group_path_count 1]
  foreach clock $$clocks {
    puts $$summary "internal $$corner $$clock [worst_by_clock $$ends $$clock]"
  }
  report_checks -path_delay max -corner $$corner -group_path_count 10 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $$reports/sta_paths_$$corner.rpt
}
report_checks -path_delay max -corner WC -from [all_registers] -to [all_registers] \
  -group_path_count 10 -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 \
  > $$reports/sta_reg2reg_WC.rpt
check_setup -verbose > $$reports/sta_check.rpt
puts $$summary "end"
close $$summary
file rename -force $$reports/sta_summary.rpt.part $$reports/sta_summary.rpt
endef

# Every unit at its widest slot, one after another. The whole switch does not
# fit the build machine's memory, so this set stands in for it. The lane map
# has no clock and is timed only inside the whole switch.
SYNTH_UNITS ?= pza_link pza_hotplug pza_egress pza_queue pza_sched pza_cfg pza_mgmt pza_xbar \
               pza_bank_pool pza_rx_align pza_ingress

.PHONY: synth synth-report synth-all
synth-all:
	@mkdir -p $(BUILD)/syn
	@failed=(); \
	for unit in $(SYNTH_UNITS); do \
	  echo "synth-all: $$unit, log in $(BUILD)/syn/$$unit.log"; \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory synth DESIGN=$$unit >$(BUILD)/syn/$$unit.log 2>&1; then \
	    echo "synth-all: $$unit done in $$(($$(date +%s) - start)) s"; \
	    grep -E '^design |^  clk ' $(BUILD)/syn/$$unit.log | sed 's/^/  /'; \
	  else \
	    echo "synth-all: $$unit FAIL after $$(($$(date +%s) - start)) s"; \
	    tail -n 5 $(BUILD)/syn/$$unit.log | sed 's/^/  /'; \
	    failed+=($$unit); \
	  fi; \
	done; \
	[[ $${#failed[@]} -eq 0 ]] || { echo "synth-all: failed: $${failed[*]}" >&2; exit 1; }

synth:
	@$(call require,yosys)
	@$(call require,openroad)
	@echo "synth: $(DESIGN) in $(SYN_WORK)"
	@rm -f $(SYN_REPORTS)/sta_summary.rpt
	@: $(shell mkdir -p $(SYN_WORK))$(file >$(SYN_WORK)/sta.tcl,$(SYN_STA_TCL))
	$(SYN_FLOW) synth
	@echo "synth: timing $(DESIGN) at the WC and BC corners"
	$(SYN_FLOW) run RUN_SCRIPT=$(SYN_WORK)/sta.tcl RUN_LOG_NAME_STEM=sta
	@python3 syn/report.py $(SYN_REPORTS)

synth-report:
	@python3 syn/report.py $(SYN_REPORTS)

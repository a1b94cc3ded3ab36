# OpenROAD flow configuration for ASAP7

PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Pick the block, the whole switch unless DESIGN names a unit top or a module
# inside a unit, which is read with the rest of its unit's folder
DESIGN ?= pza_top
MODULE_FILE := $(firstword $(wildcard $(PROJECT_ROOT)/rtl/*/$(DESIGN).sv))
UNIT := $(or $(patsubst $(PROJECT_ROOT)/rtl/%/$(DESIGN).sv,%,$(MODULE_FILE)), \
             $(patsubst pza_%,%,$(DESIGN)))
export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)
export PLATFORM = asap7

# Collect the sources from the file lists
read_list = $(if $1,$(shell cat $(PROJECT_ROOT)/$1))
unique = $(if $1,$(firstword $1) $(call unique,$(filter-out $(firstword $1),$1)))
UNIT_LIST := $(firstword $(wildcard $(PROJECT_ROOT)/rtl/$(UNIT).f) \
               $(filter-out %checkers.f,$(wildcard $(PROJECT_ROOT)/rtl/$(UNIT)/*.f)))

# A unit without a list of its own is read from its folder, packages first, and
# a top-level block from its own file.
ifeq ($(DESIGN),pza_top)
  SOURCES := $(call read_list,rtl/pza.f)
else ifneq ($(UNIT_LIST),)
  SOURCES := rtl/pza_pkg.sv $(call read_list,rtl/lib.f) \
             $(call read_list,$(patsubst $(PROJECT_ROOT)/%,%,$(UNIT_LIST)))
else ifneq ($(wildcard $(PROJECT_ROOT)/rtl/$(DESIGN).sv),)
  SOURCES := rtl/pza_pkg.sv $(call read_list,rtl/lib.f) rtl/$(DESIGN).sv
else
  UNIT_SOURCES := $(filter-out %_checker.sv,$(wildcard $(PROJECT_ROOT)/rtl/$(UNIT)/*.sv))
  SOURCES := rtl/pza_pkg.sv $(call read_list,rtl/lib.f) \
             $(patsubst $(PROJECT_ROOT)/%,%,$(filter %_pkg.sv,$(UNIT_SOURCES)) \
               $(filter-out %_pkg.sv,$(UNIT_SOURCES)))
endif
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(call unique,$(SOURCES)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl $(PROJECT_ROOT)/include
export SDC_FILE = $(PROJECT_ROOT)/syn/pza.sdc

# Select the slot of slot-parameterized units and of the per-port modules that
# are laid out alone, with the parameters their unit gives them
SLOT ?= 0
ifneq ($(filter pza_ingress pza_queue pza_egress pza_link pza_xbar_output,$(DESIGN)),)
  export VERILOG_TOP_PARAMS = SLOT $(SLOT)
else ifeq ($(DESIGN),pza_sched_egress)
  export VERILOG_TOP_PARAMS = EGRESS $(SLOT) ROWS_CAPACITY pza_pkg::slot_staging_rows($(SLOT))
else ifneq ($(filter pza_cfg_bridge pza_cfg_aer,$(DESIGN)),)
  export VERILOG_TOP_PARAMS = PORT $(SLOT)
endif

# Map RAMs over 4,096 bits to the platform macros
export VERILOG_DEFINES += -DPZA_ASAP7
MACROS := fakeram7_64x256 fakeram7_256x256 fakeregfile_32x46 fakeregfile_64x64 \
          fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Synthesize with slang, keep large modules, skip the generic ABC pass
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# Map at the slow corner and time both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Keep later stages usable from the same configuration
export MACRO_PLACE_HALO = 2 2
export PRE_CTS_TCL = $(PROJECT_ROOT)/syn/time_resets.tcl

# Repair setup and hold again after global route, from the wires of the global
# router. Repaired only after the clock tree, the outputs of the receive
# alignment lost 30 ps of hold to the routed wires and failed by 10.5 ps at BC.
# The egress skips this repair, because its incremental reroute stopped at
# GRT-0232 (congestion too high) on slot 5, although the first global route of
# that block has no overflow at 18% usage.
ifeq ($(DESIGN),pza_egress)
  export SKIP_INCREMENTAL_REPAIR ?= 1
endif
export SKIP_INCREMENTAL_REPAIR ?= 0

# Repair hold after the clock tree to 20 ps rather than 0 ps. The extracted
# wires of the routed layout took up to 6.6 ps back from outputs that the
# repair had left at 0 ps under estimated wires.
export HOLD_SLACK_MARGIN ?= 20

# Give the receive alignment a larger die, because its 2,315 pins need a
# perimeter of 222 um at two tracks apart and 40% utilization gives 174 um
ifeq ($(DESIGN),pza_rx_align)
  export CORE_UTILIZATION ?= 20
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Keep one free site on each side of every cell. Abutting cells put their M1
# pins on neighboring tracks, and the M2 stubs that reach them then fall inside
# each other's end-of-line keep-out, the most common router violation here.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1

# Repair setup at the worst 5% of failing endpoints only, to keep the layout
# runs short. Input to output paths fail by construction under the even port
# split, and chasing every one of them multiplies the run time.
export TNS_END_PERCENT ?= 5

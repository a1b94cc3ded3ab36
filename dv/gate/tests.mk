# Switch test on synthesized units

# make gate-top                                 tb_config with the synthesized pza_cfg
# make gate-top GATE_TOP_UNITS="pza_cfg pza_egress:0" GATE_TOP_TEST=tb_main_x16
# make gate-top GATE_TOP_FAULT=<instance>=<cell>  the same on a copy with one cell swapped
GATE_TOP_UNITS ?= pza_cfg
GATE_TOP_TEST ?= tb_config
GATE_TOP_FAULT ?=

# Take the flip-flops from dv/gate/asap7_flops.v, which explains why, and the
# other cells from the library
GATE_TOP_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(ASAP7_CELL_MODELS)) dv/gate/asap7_flops.v

# Name the model by its units, so that each set keeps its own build
gate_top_work = $(subst :,_slot,$(patsubst %:0,%,$1))
GATE_TOP_KEY = gate_top-$(subst $() ,-,$(foreach unit,$(GATE_TOP_UNITS),$(call gate_top_work,$(unit))))$(if \
  $(GATE_TOP_FAULT),-fault)
GATE_TOP_DIR = $(BUILD)/gate/$(GATE_TOP_KEY)

# Synthesize each unit with the flow of make synth, at its slot
define gate_top_synth_rule
.PHONY: gate-top.synth.$(call gate_top_work,$1)
gate-top.synth.$(call gate_top_work,$1): DESIGN = $(word 1,$(subst :, ,$1))
gate-top.synth.$(call gate_top_work,$1): SLOT = $(or $(word 2,$(subst :, ,$1)),0)
gate-top.synth.$(call gate_top_work,$1):
	@$$(call require,yosys)
	@echo "gate-top: synthesizing $$(DESIGN) at slot $$(SLOT) in $$(SYN_WORK)"
	@start=$$$$(date +%s); $$(TIMED) env $$(SYN_FLOW) synth > $$(SYN_WORK).gate-top.log 2>&1 || \
	  { tail -n 20 $$(SYN_WORK).gate-top.log; echo "gate-top: FAIL synthesizing $$(DESIGN)" >&2; exit 1; }; \
	echo "gate-top: $$(DESIGN) synthesized in $$$$(($$$$(date +%s) - start)) s, log in $$(SYN_WORK).gate-top.log"
endef
$(foreach unit,$(GATE_TOP_UNITS),$(eval $(call gate_top_synth_rule,$(unit))))

# The whole-switch test runs with its own arguments and checks. Every
# netlist keeps its ports, and a module named after its unit instantiates it,
# so pza_top is read unchanged. The checkers bound inside a replaced unit
# are left out, because they name its internal signals.
.PHONY: gate-top
gate-top: $(foreach unit,$(GATE_TOP_UNITS),gate-top.synth.$(call gate_top_work,$(unit)))
	@$(call require,verilator)
	@[[ -n "$(filter $(GATE_TOP_TEST):pza_tb:dv/pza_tb.f,$(TESTS) $(TESTS_FULL))" ]] || \
	  { echo "gate-top: $(GATE_TOP_TEST) is not a whole-switch test of dv/tests.mk" >&2; exit 1; }
	@rm -rf $(GATE_TOP_DIR)
	@python3 dv/gate/gate_top.py --build $(BUILD) --output $(GATE_TOP_DIR) --units $(GATE_TOP_UNITS) \
	  $(if $(GATE_TOP_FAULT),--fault $(GATE_TOP_FAULT)) --cells $(GATE_TOP_CELLS)
	$(JOB_SERVER_PREFIX)@scripts/timed.sh $@.build scripts/test.sh build $(GATE_TOP_KEY) pza_tb $(GATE_TOP_DIR)/pza_tb.f -O1
	@scripts/timed.sh $@.run scripts/test.sh run $(GATE_TOP_KEY).$(GATE_TOP_TEST) $(GATE_TOP_KEY) pza_tb \
	  $($(GATE_TOP_TEST)_ARGS)
	@result=$$(cat $(BUILD)/test/$(GATE_TOP_KEY).$(GATE_TOP_TEST)/result); [[ $$result == PASS ]] || \
	  { echo "gate-top: FAIL, $(GATE_TOP_TEST) ended $$result with $(GATE_TOP_UNITS) synthesized" >&2; exit 1; }
	@echo "gate-top: PASS, $(GATE_TOP_TEST) with $(GATE_TOP_UNITS) synthesized"

# router and equivalence checker runs behind make pnr, and gate-level simulator runs

LAYOUT_BIN ?= laypnr

PNR_BUILD  := $(BUILD)/pnr
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_CORES  ?= $(shell nproc)
PNR_INPUTS := $(shell sed 's://.*::' $(FLIST)) syn/unit.sdc syn/unit_ports.tcl syn/unit_split.tcl $(SYNTH_SCRIPT)

# A unit named MODULE_x128 is MODULE laid out with the bonded build's parameters,
# PNR_PARAMS_MODULE_x128 (name=value words), in a folder of its own. A unit named
# MODULE_reduced is MODULE at the smaller size that PNR_PARAMS_MODULE_reduced gives.
pnr_module = $(patsubst %_reduced,%,$(patsubst %_x128,%,$(1)))

# The stock flow writes some constraint files as side effects of other
# targets, so each unit runs it serially even under make -j.
PNR_FLOW = $(MAKE) -j1 --no-keep-going --no-print-directory -C $(PNR_BUILD)/$(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(call pnr_module,$(1)) DESIGN_NICKNAME=$(1) \
	SYNTH_NETLIST_FILES=$(abspath $(PNR_BUILD)/$(1)/synth/$(call pnr_module,$(1)).v) \
	NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v $(LAYOUT_BIN))

# the stamps of a unit's steps are kept, so that a rerun redoes only what changed
.PRECIOUS: $(PNR_BUILD)/%/synth.done $(PNR_BUILD)/%/layout.done

# slow-corner synthesis with the inner stages that guide the equivalence check
$(PNR_BUILD)/%/synth.done: $(PNR_INPUTS)
	rm -rf $(PNR_BUILD)/$*/synth $(PNR_BUILD)/$*/equiv
	mkdir -p $(PNR_BUILD)/$*/synth $(PNR_BUILD)/$*/equiv/in
	SYNTH_PARAMS="$(PNR_PARAMS_$*)" SYNTH_STAGES=$(PNR_BUILD)/$*/equiv/in/stages DESIGN_NICKNAME=$* \
		$(SYNTH_BIN) $(SYNTH_SCRIPT) $(call pnr_module,$*) syn/unit.sdc \
		$(PNR_BUILD)/$*/synth $(FLIST) > $(PNR_BUILD)/$*/synth/synth.log 2>&1 \
		|| { tail -20 $(PNR_BUILD)/$*/synth/synth.log; exit 1; }
	touch $@

# stock flow to the final layout, then the sign-off figures of both corners
$(PNR_BUILD)/%/layout.done: $(PNR_BUILD)/%/synth.done $(wildcard syn/pnr/*.mk syn/pnr/*.tcl)
	rm -rf $(addprefix $(PNR_BUILD)/$*/,results logs reports objects equiv/result)
	$(call PNR_FLOW,$*) finish > $(PNR_BUILD)/$*/flow.log 2>&1 \
		|| { tail -30 $(PNR_BUILD)/$*/flow.log; exit 1; }
	$(call PNR_FLOW,$*) run RUN_SCRIPT=$(abspath syn/pnr/signoff.tcl) RUN_LOG_NAME_STEM=7_signoff \
		> $(PNR_BUILD)/$*/signoff.log 2>&1 || { tail -30 $(PNR_BUILD)/$*/signoff.log; exit 1; }
	touch $@

$(PNR_BUILD)/%/equiv.done: $(PNR_BUILD)/%/layout.done tools/pnr_equiv.sh
	EQUIV_BIN=$(EQUIV_BIN) SYNTH_BIN=$(SYNTH_BIN) PNR_PARAMS="$(PNR_PARAMS_$*)" \
		tools/pnr_equiv.sh $* $(PNR_BUILD)/$* $(FLIST)
	touch $@

# Split points of the unit ports for syn/unit_split.tcl, from both builds of
# the top synthesized with the layout units kept as modules and timed by the router.
BUDGET_BUILD := $(BUILD)/budget
BUDGET_KEEP = $(SYNTH_UNITS)
BUDGET_BONDED = $(foreach unit,$(filter %_x128,$(PNR_UNITS)),$(call pnr_module,$(unit))=$(unit))

.PHONY: port-budget
port-budget:
	mkdir -p $(BUDGET_BUILD)/x64 $(BUDGET_BUILD)/x128
	SYNTH_KEEP="$(BUDGET_KEEP)" $(call SYNTH_RUN_IN,$(TOP),syn/rd2d.sdc,$(BUDGET_BUILD)/x64)
	SYNTH_KEEP="$(BUDGET_KEEP) rd2d_bond_xbar" SYNTH_PARAMS="MODULES=2" $(call SYNTH_RUN_IN,$(TOP),syn/rd2d.sdc,$(BUDGET_BUILD)/x128)
	SPLIT_NETLIST=$(BUDGET_BUILD)/x64/$(TOP).v SPLIT_SDC=syn/rd2d.sdc SPLIT_OUT=$(BUDGET_BUILD)/x64/split.txt \
		$(LAYOUT_BIN) -exit syn/budget/port_split.tcl > $(BUDGET_BUILD)/x64/split.log 2>&1 \
		|| { tail -20 $(BUDGET_BUILD)/x64/split.log; exit 1; }
	SPLIT_NETLIST=$(BUDGET_BUILD)/x128/$(TOP).v SPLIT_SDC=syn/rd2d.sdc SPLIT_OUT=$(BUDGET_BUILD)/x128/split.txt \
		SPLIT_UNITS="$(BUDGET_BONDED)" $(LAYOUT_BIN) -exit syn/budget/port_split.tcl > $(BUDGET_BUILD)/x128/split.log 2>&1 \
		|| { tail -20 $(BUDGET_BUILD)/x128/split.log; exit 1; }
	python3 syn/budget/port_budget.py syn/unit_split.tcl $(BUDGET_BUILD)/x64/split.txt $(BUDGET_BUILD)/x128/split.txt

# netlist of the whole top for the gate-level runs
GATE_BUILD := $(BUILD)/gate

$(GATE_BUILD)/rd2d_top.v: $(PNR_INPUTS) syn/rd2d.sdc
	mkdir -p $(GATE_BUILD)
	$(SYNTH_BIN) $(SYNTH_SCRIPT) rd2d_top syn/rd2d.sdc $(GATE_BUILD) $(FLIST) > $(GATE_BUILD)/rd2d_top.log 2>&1 \
		|| { tail -20 $(GATE_BUILD)/rd2d_top.log; exit 1; }

# cell models without timing checks, and registers that start at x
gate xstart: export SIM_RUN = $(SIM_BIN) sim -nospecify -f {filelist} --top {top} --seed {seed} -sv_lib {dpi} {plusargs}

SYNTH_SCRIPT := tools/synth.tcl

# one run: $(call SYNTH_RUN,module,constraints), or into another folder with
# $(call SYNTH_RUN_IN,module,constraints,folder); SYNTH_PARAMS in the environment sets parameters
SYNTH_RUN_IN = $(SYNTH_BIN) $(SYNTH_SCRIPT) $(1) $(2) $(3) $(FLIST) > $(3)/$(1).log 2>&1 \
	|| { tail -20 $(3)/$(1).log; exit 1; }
SYNTH_RUN = $(call SYNTH_RUN_IN,$(1),$(2),$(BUILD)/synth)

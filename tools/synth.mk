SYNTH_SCRIPT := tools/synth.tcl

# one run: $(call SYNTH_RUN,module,constraints)
SYNTH_RUN = $(SYNTH_BIN) $(SYNTH_SCRIPT) $(1) $(2) $(BUILD)/synth $(FLIST) > $(BUILD)/synth/$(1).log 2>&1 \
	|| { tail -20 $(BUILD)/synth/$(1).log; exit 1; }

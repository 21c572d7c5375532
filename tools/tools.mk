# SYNTHESIS LINT
# Refuses latches, combinational loops, undriven and multiply driven nets in the shipped builds.
SYNTH_LINT := gatesyn lint --top dvr_top --rules chip --no-latches
ELAB_RESULTS := $(foreach build,large small,$(BUILD)/logs/elab/$(build).result)

.PHONY: elab

elab:
	@rm -f $(ELAB_RESULTS)
	@$(MAKE) --no-print-directory -j$(NPROC) $(ELAB_RESULTS)
	$(call summary,$(ELAB_RESULTS))

$(BUILD)/logs/elab/%.result: FORCE
	$(call check,elab/$*,$(SYNTH_LINT) -f rtl/build_$*.f)

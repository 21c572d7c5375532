# SIMULATION
# make test and make mutants run in Poppy; SIM=verilator builds every test with Verilator instead.
SIM ?= poppy
export SIM

# MACROS
# The register-file macros that the RAM wrapper can pick. Synthesis takes each from its Liberty
# file as a cell and never builds its simulation model, and the lint keeps it as a black box.
MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_MODELS = $(foreach macro,$(MACROS),dv/macros/$(macro).v)
MACRO_LIBS = $(foreach macro,$(MACROS),$(SYNTH_PLATFORM)/lib/NLDM/$(macro).lib)

# SYNTHESIS LINT
# Refuses latches, combinational loops, undriven and multiply driven nets in the shipped builds.
SYNTH_LINT := gatesyn lint --top dvr_top --rules chip --no-latches $(foreach macro,$(MACROS),--blackbox $(macro))
ELAB_RESULTS := $(foreach build,large small,$(BUILD)/logs/elab/$(build).result) \
                $(foreach list,$(LSU_LISTS),$(BUILD)/logs/elab/$(list).result)

.PHONY: elab

elab:
	@rm -f $(ELAB_RESULTS)
	@$(MAKE) --no-print-directory -j$(NPROC) $(ELAB_RESULTS)
	$(call summary,$(ELAB_RESULTS))

$(BUILD)/logs/elab/lsu_%.result: FORCE
	$(call check,elab/lsu_$*,gatesyn lint --top $(LSU_TOP) --rules chip --no-latches -f rtl/lsu_$*.f)

$(BUILD)/logs/elab/%.result: FORCE
	$(call check,elab/$*,$(SYNTH_LINT) -f rtl/build_$*.f)

# SYNTHESIS
# Slow-corner libraries and barred cells as the flow's ASAP7 configuration lists them
SYNTH_PLATFORM = $(FLOW_HOME)/platforms/asap7
platform_setting = $(shell MAKEFLAGS= make -s --no-print-directory PLATFORM_DIR=$(SYNTH_PLATFORM) \
  -f $(SYNTH_PLATFORM)/config.mk --eval 'show-setting: ; @echo $$($(1))' show-setting)

SYNTH_ROOT ?= .
SYNTH_LIST ?= rtl/build_large.f
SYNTH_SDC ?= syn/dvr_top.sdc
SYNTH_KEEP ?= dvr_chain dvr_lane dvr_rdarb dvr_wrbuf dvr_bank
SYNTH_THREADS ?= 2
SYNTH_DIR = $(BUILD)/synth

define SYNTH_RUN
@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
@echo "synthesis of $(SYNTH_LIST), log $(SYNTH_DIR)/synth.log"
@start=$$(date +%s); \
gatesyn tools/synth.tcl root=$(SYNTH_ROOT) list=$(SYNTH_LIST) sdc=$(SYNTH_SDC) out=$(SYNTH_DIR) \
  top=dvr_top reset=rst_n "keep=$(SYNTH_KEEP)" threads=$(SYNTH_THREADS) \
  "libs=$(call platform_setting,WC_NLDM_LIB_FILES)" "macro_libs=$(MACRO_LIBS)" \
  'dont_use=$(call platform_setting,DONT_USE_CELLS)' \
  > $(SYNTH_DIR)/synth.log 2>&1 || { grep -E '^(ERROR|Error)' $(SYNTH_DIR)/synth.log; exit 1; }; \
python3 tools/synth_summary.py $(SYNTH_DIR) --netlist $(SYNTH_DIR)/dvr_top.v \
  --seconds $$(($$(date +%s) - start)) $(if $(strip $(SYNTH_KEEP)),,--flat)
endef

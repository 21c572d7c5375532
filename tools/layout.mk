# LAYOUT
# Each unit of PNR_UNITS is synthesized by gatesyn from PNR_LIST and laid out by laypnr under
# the stock flow, with the netlist handed over as SYNTH_NETLIST_FILES.
PNR_UNITS ?= dvr_chain dvr_lane dvr_xlane
PNR_LIST ?= syn/pnr/dvr_pnr.f
PNR_SDC ?= syn/pnr/dvr_pnr.sdc
PNR_CONFIG ?= syn/pnr/config.mk
PNR_CORES ?= 4
PNR_DIR = $(BUILD)/pnr
PNR_EXE := $(shell command -v laypnr)

# Barred cells and slow-corner libraries of the platform, as make synth reads them
PNR_LIB_FLAGS = $(foreach lib,$(call platform_setting,WC_NLDM_LIB_FILES),--lib $(lib))
PNR_DONT_USE_FLAGS = $(foreach cell,$(call platform_setting,DONT_USE_CELLS),--dont-use '$(cell)')

# $(call pnr_synth,UNIT,LIST,FOLDER) writes FOLDER/UNIT.v, its stages and the reference for
# the equivalence check. A constraint that gatesyn could not apply (SDC-002, SDC-006) fails.
define pnr_synth
rm -rf $(3) && mkdir -p $(3) && \
gatesyn --top $(1) $(PNR_LIB_FLAGS) $(PNR_DONT_USE_FLAGS) --sdc $(PNR_SDC) --same-polarity \
  --reset rst_n --language 1364-2005 --threads $(PNR_CORES) --stages $(3)/stages \
  --stat $(3)/cells.rpt -o $(3)/$(1).v -f $(2) > $(3)/synth.log 2>&1 && \
! grep -E 'SDC-00[26]' $(3)/synth.log && \
gatesyn ref --top $(1) $(PNR_LIB_FLAGS) --language 1364-2005 -o $(3)/ref.v \
  --findings $(3)/ref.found -f $(2) > $(3)/ref.log 2>&1
endef

# The flow's synthesis step is skipped by handing make its two outputs as old (-o), as the
# flow would otherwise copy the netlist anew and redo every stage.
define pnr_flow
results=$(abspath $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base); \
rm -rf $(PNR_DIR)/$(1)/flow && mkdir -p $$results && \
cp $(PNR_DIR)/$(1)/synth/$(1).v $$results/1_2_yosys.v && cp $(PNR_SDC) $$results/1_2_yosys.sdc && \
$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  DESIGN_NAME=$(1) WORK_HOME=$(abspath $(PNR_DIR)/$(1)/flow) FLOW_HOME=$(FLOW_HOME) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(1)/synth/$(1).v) OPENROAD_EXE=$(PNR_EXE) \
  NUM_CORES=$(PNR_CORES) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish \
  > $(PNR_DIR)/$(1)/flow.log 2>&1
endef

.PHONY: pnr pnr-unit

pnr:
	@test -n "$(PNR_EXE)" || { echo "laypnr not found"; exit 1; }
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; exit $$status

pnr-unit:
	@echo "layout of $(PNR_UNIT), logs in $(PNR_DIR)/$(PNR_UNIT)"
	@start=$$(date +%s); \
	$(call pnr_synth,$(PNR_UNIT),$(PNR_LIST),$(PNR_DIR)/$(PNR_UNIT)/synth) || \
	  { echo "FAIL synthesis of $(PNR_UNIT) (log $(PNR_DIR)/$(PNR_UNIT)/synth/synth.log)"; exit 1; }; \
	synth=$$(date +%s); \
	$(call pnr_flow,$(PNR_UNIT)) || \
	  { tail -20 $(PNR_DIR)/$(PNR_UNIT)/flow.log; echo "FAIL layout of $(PNR_UNIT) (log $(PNR_DIR)/$(PNR_UNIT)/flow.log)"; exit 1; }; \
	end=$$(date +%s); \
	python3 syn/pnr/signoff.py --unit $(PNR_UNIT) \
	  --cells $(PNR_DIR)/$(PNR_UNIT)/synth/cells.rpt \
	  --reports $(PNR_DIR)/$(PNR_UNIT)/flow/reports/asap7/$(PNR_UNIT)/base \
	  --synth-seconds $$((synth - start)) --layout-seconds $$((end - synth)) \
	  > $(PNR_DIR)/$(PNR_UNIT)/signoff.txt; status=$$?; cat $(PNR_DIR)/$(PNR_UNIT)/signoff.txt; exit $$status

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

# Barred cells and slow-corner libraries of the platform, as make synth reads them, with the
# macro libraries last
PNR_LIBS = $(call platform_setting,WC_NLDM_LIB_FILES) $(MACRO_LIBS)
PNR_LIB_FLAGS = $(foreach lib,$(PNR_LIBS),--lib $(lib))
PNR_DONT_USE_FLAGS = $(foreach cell,$(call platform_setting,DONT_USE_CELLS),--dont-use '$(cell)')

# $(call macro_free_list,LIST,COPY) copies LIST without the lines that name a macro model. A
# model that a nested list still names is read, and gatesyn then puts the cell in its place
# with SV-003/cell-text, on which the steps below fail.
macro_free_list = grep -v -x -F $(foreach model,$(MACRO_MODELS),-e $(model)) $(1) > $(2)

# $(call pnr_synth,UNIT,LIST,FOLDER,THREADS) writes FOLDER/UNIT.v and the stages that guide
# the equivalence check. A constraint that gatesyn could not apply (SDC-002, SDC-006) fails.
define pnr_synth
rm -rf $(3) && mkdir -p $(3) && $(call macro_free_list,$(2),$(3)/sources.f) && \
gatesyn --top $(1) $(PNR_LIB_FLAGS) $(PNR_DONT_USE_FLAGS) --sdc $(PNR_SDC) --same-polarity \
  --reset rst_n --language 1364-2005 --threads $(4) --stages $(3)/stages \
  --stat $(3)/cells.rpt -o $(3)/$(1).v -f $(3)/sources.f > $(3)/synth.log 2>&1 && \
! grep -E 'SDC-00[26]|SV-003/cell-text' $(3)/synth.log
endef

# $(call pnr_ref,UNIT,FOLDER) writes the reference of the equivalence check and its findings
# from the list that pnr_synth left in FOLDER
define pnr_ref
gatesyn ref --top $(1) $(PNR_LIB_FLAGS) --language 1364-2005 -o $(2)/ref.v \
  --findings $(2)/ref.found -f $(2)/sources.f > $(2)/ref.log 2>&1 && \
! grep -E 'SV-003/cell-text' $(2)/ref.log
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

define PNR_RUN
@$(MAKE) --no-print-directory pnr-cover
@status=0; for unit in $(PNR_UNITS); do \
  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
done; exit $$status
endef

# The units must hold all but PNR_TOP_SHARE percent of the top's cells at the same sizes, or
# logic that no unit holds would go through layout nowhere.
PNR_TOP_SHARE ?= 5

.PHONY: pnr-cover pnr-unit

pnr-cover:
	@mkdir -p $(PNR_DIR)/top; start=$$(date +%s); \
	$(call macro_free_list,$(PNR_LIST),$(PNR_DIR)/top/sources.f) && \
	gatesyn --top dvr_top $(PNR_LIB_FLAGS) $(PNR_DONT_USE_FLAGS) --sdc $(PNR_SDC) --same-polarity \
	  --reset rst_n --language 1364-2005 --threads $(PNR_CORES) $(foreach unit,$(PNR_UNITS),--keep $(unit)) \
	  --stat $(PNR_DIR)/top/cells.rpt -f $(PNR_DIR)/top/sources.f > $(PNR_DIR)/top/synth.log 2>&1 && \
	  ! grep -E 'SV-003/cell-text' $(PNR_DIR)/top/synth.log || \
	  { echo "FAIL synthesis of dvr_top with the units kept (log $(PNR_DIR)/top/synth.log)"; exit 1; }; \
	awk -v share=$(PNR_TOP_SHARE) -v seconds=$$(($$(date +%s) - start)) \
	  '/^=== / { module = $$2 } / cells$$/ && !(module in cells) { cells[module] = $$1 } \
	  END { top = cells["dvr_top"]; total = cells["design"]; \
	    if (top == "" || total == "") { print "FAIL no cell counts in the report"; exit 1 } \
	    for (module in cells) if (module != "design") printf "%s %d cells\n", module, cells[module]; \
	    printf "dvr_top outside the units: %d of %d cells (%.1f%%), %d s\n", top, total, 100 * top / total, seconds; \
	    if (100 * top > share * total) { print "FAIL the units leave more than " share "% of the cells"; exit 1 } }' \
	  $(PNR_DIR)/top/cells.rpt | tee $(PNR_DIR)/top/cover.txt; \
	grep -q '^dvr_top outside the units' $(PNR_DIR)/top/cover.txt && ! grep -q '^FAIL' $(PNR_DIR)/top/cover.txt

pnr-unit:
	@test -n "$(PNR_EXE)" || { echo "FAIL layout of $(PNR_UNIT): laypnr not found"; exit 1; }
	@echo "layout of $(PNR_UNIT), logs in $(PNR_DIR)/$(PNR_UNIT)"
	@start=$$(date +%s); \
	{ $(call pnr_synth,$(PNR_UNIT),$(PNR_LIST),$(PNR_DIR)/$(PNR_UNIT)/synth,$(PNR_CORES)) && \
	  $(call pnr_ref,$(PNR_UNIT),$(PNR_DIR)/$(PNR_UNIT)/synth); } || \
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

# EQUIVALENCE
# eqcheck refuses inputs in its working folder and paths through links, so each check runs in
# the real path of its folder with the inputs in in/. An x that the reference findings name
# (x, undriven, full_case, parallel_case) is taken as don't care, as gatesyn's ref page asks.
EQ_BUDGET_S ?= 1800
EQ_THREADS ?= 4

define eq_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(1)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(strip $(PNR_LIBS)),'$(lib)'))]
mode: replace
golden_x: GOLDEN_X
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: $(EQ_THREADS)
budget_wall_s: $(EQ_BUDGET_S)
endef
space := $(subst ,, )
comma := ,

define EQ_RUN
@status=0; for unit in $(PNR_UNITS); do \
  $(MAKE) --no-print-directory eq-unit PNR_UNIT=$$unit || status=1; \
done; exit $$status
endef

.PHONY: eq-unit

eq-unit: export EQ_JOB = $(call eq_job,$(PNR_UNIT))
eq-unit:
	@synth=$(PNR_DIR)/$(PNR_UNIT)/synth; eq=$(PNR_DIR)/$(PNR_UNIT)/eq; \
	routed=$(PNR_DIR)/$(PNR_UNIT)/flow/results/asap7/$(PNR_UNIT)/base/6_final.v; \
	for file in $$synth/ref.v $$synth/ref.v.boxes $$synth/ref.found $$routed; do \
	  test -f $$file || { echo "FAIL eq $(PNR_UNIT): no $$file (run make pnr first)"; exit 1; }; \
	done; \
	rm -rf $$eq && mkdir -p $$eq/in && cp -r $$synth/ref.v $$synth/ref.v.boxes $$synth/stages $$eq/in/ && \
	cp $$routed $$eq/in/net.v && \
	if grep -qE '^(x|undriven|full_case|parallel_case) ' $$synth/ref.found; then x=dont_care; else x=free; fi; \
	printf '%s\n' "$$EQ_JOB" | sed "s/GOLDEN_X/$$x/" > $$eq/job.yaml; \
	cd $$(realpath $$eq) && start=$$(date +%s); \
	eqcheck --config job.yaml > run.log 2>&1; status=$$?; \
	echo "eq $(PNR_UNIT): exit $$status, golden_x $$x, $$(($$(date +%s) - start)) s" | tee result.txt; \
	tail -3 run.log; \
	if [ $$status -eq 0 ]; then echo "PASS eq $(PNR_UNIT)"; else echo "FAIL eq $(PNR_UNIT) (log $$(pwd)/run.log)"; exit 1; fi

# GATE-LEVEL RUNS
# The small build's netlist runs in Poppy from X with the platform's cell models and without
# their specify blocks. The top-level test takes the testbench's file list without the bound
# checkers and cover module, which reach into units that the flat netlist no longer has. The testbench sets the
# parameters of dvr_top, so a copy of the netlist declares them, unused: its sizes are those of
# GATE_LIST, from which the testbench takes its own.
GATE_DIR = $(BUILD)/gate
GATE_LIST ?= rtl/build_small.f
GATE_TEST ?= random
GATE_SEED ?= 1
GATE_ARGS ?=
GATE_THREADS ?= 2
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_PARAMS = $(shell grep '^-G' $(GATE_LIST))

define GATE_RUN
@$(MAKE) --no-print-directory gate-synth
@status=0; $(MAKE) --no-print-directory gate-reset || status=1; \
$(MAKE) --no-print-directory gate-test || status=1; exit $$status
endef

.PHONY: gate-synth gate-reset gate-test

gate-synth:
	@echo "synthesis of $(GATE_LIST) for the gate-level runs, log $(GATE_DIR)/synth/synth.log"
	@start=$$(date +%s); \
	$(call pnr_synth,dvr_top,$(GATE_LIST),$(GATE_DIR)/synth,$(GATE_THREADS)) || \
	  { echo "FAIL synthesis for the gate-level runs"; exit 1; }; \
	echo "netlist $(GATE_DIR)/synth/dvr_top.v, $$(awk '/ cells$$/ {print $$1; exit}' $(GATE_DIR)/synth/cells.rpt) cells, $$(($$(date +%s) - start)) s"

gate-reset:
	@test -f $(GATE_DIR)/synth/dvr_top.v || { echo "FAIL gate-reset: no netlist (make gate-synth)"; exit 1; }
	@mkdir -p $(GATE_DIR)/reset; start=$$(date +%s); \
	if grep -qw m_wr_oldest_valid $(GATE_DIR)/synth/dvr_top.v; then stage=+define+DVR_WRITE_STAGE; \
	else stage=; echo "note: the netlist has no write port stage outputs (m_wr_oldest_*, m_wr_accept*, m_ld_accept)"; fi; \
	if poppy sim --top dvr_gate_reset_tb --seed 1 --threads $(GATE_THREADS) --build-threads $(GATE_THREADS) \
	    -nospecify $$stage $(GATE_PARAMS) -f dv/gate/files.f \
	    $(GATE_DIR)/synth/dvr_top.v $(GATE_CELLS) > $(GATE_DIR)/reset/run.log 2>&1 && \
	    grep -q '^PASS' $(GATE_DIR)/reset/run.log; then \
	  echo "PASS gate-reset ($$(($$(date +%s) - start)) s)"; \
	else grep -E 'ERROR|Error|error|FAIL' $(GATE_DIR)/reset/run.log | sort -u | head -20; \
	  echo "FAIL gate-reset (log $(GATE_DIR)/reset/run.log)"; exit 1; fi

gate-test:
	@test -f $(GATE_DIR)/synth/dvr_top.v || { echo "FAIL gate-test: no netlist (make gate-synth)"; exit 1; }
	@mkdir -p $(GATE_DIR)/test; grep -v -e '^dv/checkers/' -e '^dv/tb/dvr_cov.sv' dv/tb/files.f > $(GATE_DIR)/test/files.f; \
	grep -E '^ *parameter integer [A-Z_]+ = ' rtl/dvr_top.v | sed 's/,*$$/;/' > $(GATE_DIR)/test/params.v; \
	awk -v params=$(GATE_DIR)/test/params.v '{ print } /^module dvr_top\(/ { header = 1 } \
	  header && /\);/ { while ((getline line < params) > 0) print line; header = 0 }' \
	  $(GATE_DIR)/synth/dvr_top.v > $(GATE_DIR)/test/dvr_top.v; \
	start=$$(date +%s); \
	if poppy sim --top tb --seed $(GATE_SEED) --threads $(GATE_THREADS) --build-threads $(GATE_THREADS) \
	    -nospecify $(GATE_PARAMS) -f $(GATE_DIR)/test/files.f \
	    $(GATE_DIR)/test/dvr_top.v $(GATE_CELLS) +test=$(GATE_TEST) +seed=$(GATE_SEED) $(GATE_ARGS) \
	    > $(GATE_DIR)/test/run.log 2>&1 && grep -q '^PASS' $(GATE_DIR)/test/run.log; then \
	  grep -E '^(CHECK|PASS)' $(GATE_DIR)/test/run.log; \
	  echo "PASS gate-test $(GATE_TEST) $(GATE_SEED) $(GATE_ARGS) ($$(($$(date +%s) - start)) s)"; \
	else grep -E 'Error|error|FAIL' $(GATE_DIR)/test/run.log | head -20; \
	  echo "FAIL gate-test (log $(GATE_DIR)/test/run.log)"; exit 1; fi

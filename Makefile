BUILD ?= build
NPROC := $(shell nproc)
LINT_LISTS := build_large build_small edge_lane1 edge_wide edge_elen32 edge_narrow
LSU_LISTS := lsu_large lsu_small lsu_lane1
LSU_TOP := dvr_lsu_iq
LINT_RESULTS := $(foreach list,$(LINT_LISTS) $(LSU_LISTS),$(BUILD)/logs/lint/$(list).verilator.result \
                  $(BUILD)/logs/lint/$(list).slang.result)

export BUILD

.PHONY: all lint test isa model formal formal-order elab mutants mutants-draw coverage synth pnr eq gate ci clean FORCE

all: ci

# $(call check,NAME,COMMAND[,WARNING]) runs COMMAND into the log beside the result file and
# writes PASS or FAIL there, so that every check runs and the summary counts what ran.
define check
@mkdir -p $(@D); \
if $(2) > $(@:.result=.log) 2>&1 $(if $(3),&& ! grep -q '$(3)' $(@:.result=.log)); then \
  echo "PASS $(1)"; else echo "FAIL $(1) (log $(@:.result=.log))"; fi | tee $@
endef

# $(call summary,RESULT_FILES) counts a missing result as a failure.
define summary
@passed=$$(cat $(1) 2>/dev/null | grep -c '^PASS'); failed=$$(($(words $(1)) - passed)); \
echo "$$passed passed, $$failed failed"; test $$failed -eq 0
endef

include tools/tools.mk
include tools/layout.mk

# LINT
lint:
	@rm -f $(LINT_RESULTS)
	@$(MAKE) --no-print-directory -j$(NPROC) $(LINT_RESULTS)
	$(call summary,$(LINT_RESULTS))

# The load-store unit's lists take its top so far, the descriptor queue.
lint_top = $(if $(filter lsu_%,$(1)),$(LSU_TOP),dvr_top)

$(BUILD)/logs/lint/%.verilator.result: FORCE
	$(call check,lint/$*/verilator,verilator --lint-only -Wall -f rtl/$*.f --top-module $(call lint_top,$*),%Warning)

$(BUILD)/logs/lint/%.slang.result: FORCE
	$(call check,lint/$*/slang,slang -Werror -f rtl/$*.f --top $(call lint_top,$*),warning:)

# SIMULATION
test:
	@status=0; python3 dv/run_tests.py $(ONLY) || status=1; \
	if [ -z "$(ONLY)" ]; then bash dv/isa/run.sh || status=1; fi; exit $$status

isa:
	bash dv/isa/run.sh

model:
	sh dv/murphi/run.sh --counterexamples

formal:
	bash dv/formal/run.sh

# Outside CI: the ordering induction does not close within its time
formal-order:
	bash dv/formal/run.sh -f dv/formal/dvr_formal_order.sby


mutants:
	python3 dv/mutants/run.py

mutants-draw:
	python3 dv/mutants/draw.py $(DRAW_ARGS)

coverage:
	python3 dv/coverage/run.py

# SYNTHESIS
synth:
	$(SYNTH_RUN)

# LAYOUT, EQUIVALENCE AND GATE-LEVEL RUNS
pnr:
	$(PNR_RUN)

eq:
	$(EQ_RUN)

gate:
	$(GATE_RUN)

# CI
ci:
	@for target in lint test elab formal mutants coverage; do \
	  echo "== make $$target"; $(MAKE) --no-print-directory $$target || exit 1; \
	done

clean:
	rm -rf $(BUILD)

FORCE:

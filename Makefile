# ============================================================================
# Makefile : lint, test, elaboration, synthesis and layout of Mintaka
# ============================================================================

TOP            := mtk_rx_top
DS_TOP         := mtk_ds_top
TOPS           := $(TOP) $(DS_TOP)
BUILD          := build
JOBS           ?= $(shell nproc)
ONLY           ?=

include tools/flow.mk

UNIT_LISTS     := $(sort $(wildcard dv/unit/*/tests.list))
TOP_LISTS      := $(wildcard dv/top/tests.list dv/top_ds/tests.list)
CHECK_LISTS    := dv/top/checks.list

.PHONY: ci all lint lint-verilator mutants mutants-draw lint-slang test test-unit test-top test-ds-long elab \
        formal synth synth-rx synth-ds pnr pnr-synth pnr-layout pnr-equiv gate-sim coverage mutants \
        demod-model ds-model slip-model clean

all: lint test elab

# Test command of the README. Every step runs; the last line counts them.
CI_STEPS       := lint test elab formal coverage mutants

ci:
	@pass=0; fail=0; \
	for step in $(CI_STEPS); do \
	  if $(MAKE) --no-print-directory $$step; then \
	    pass=$$((pass + 1)); echo "ci step $$step: PASS"; \
	  else \
	    fail=$$((fail + 1)); echo "ci step $$step: FAIL"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(TOPS))

lint-slang: $(addprefix lint-slang-,$(TOPS))

lint-verilator-%:
	verilator --lint-only -Wall -Irtl --top-module $* \
	  rtl/lint_waivers.vlt -f rtl/$*.f dv/models/macros_blackbox.v

lint-slang-%:
	slang --top $* -f rtl/$*.f dv/models/macros_blackbox.v \
	  -Wextra --error-limit=50

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	$(SIM_RUN) --jobs $(JOBS) --only '$(ONLY)' $(UNIT_LISTS) $(TOP_LISTS) $(CHECK_LISTS)

test-unit:
	$(SIM_RUN) --jobs $(JOBS) --only '$(ONLY)' $(UNIT_LISTS)

test-top:
	$(SIM_RUN) --jobs $(JOBS) --only '$(ONLY)' $(TOP_LISTS) $(CHECK_LISTS)

# Full-count DS runs, hours long, outside CI (README, section 9)
test-ds-long:
	$(SIM_RUN) --jobs $(JOBS) --timeout 200000 --build build/ds_long --only '$(ONLY)' dv/top_ds/long.list

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(TOPS))

elab-%:
	$(call elab_cmd,$*)

# ----------------------------------------------------------------------------
# Mutants: one-line faults on copies of the RTL
# ----------------------------------------------------------------------------
# Each mutant runs its unit's tests two at a time, so half as many mutants
MUTANT_JOBS    ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

mutants:
	$(MUTANT_RUN) --jobs $(MUTANT_JOBS)

mutants-draw:
	python3 dv/mutants/draw_mutants.py

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
formal:
	cd formal/ctx && sby -f ctx.sby
	cd formal/ds_search && sby -j $(JOBS) -f ds_search.sby

# ----------------------------------------------------------------------------
# Line and branch coverage of the RTL
# ----------------------------------------------------------------------------
coverage:
	python3 dv/coverage/run_coverage.py

# ----------------------------------------------------------------------------
# Reference model figures
# ----------------------------------------------------------------------------
demod-model:
	python3 dv/model/run_model.py

ds-model:
	python3 dv/model/ds/ds_track.py --figures
	python3 dv/model/ds/run_ds_model.py

slip-model:
	cd dv/model && python3 slip_model.py --write-doc

# ----------------------------------------------------------------------------
# Synthesis of the full-size design
# ----------------------------------------------------------------------------
synth: synth-rx synth-ds

synth-rx:
	mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) $(BUILD)/synth 128 $(TOP)

synth-ds:
	mkdir -p $(BUILD)/synth-ds
	$(SYNTH_CMD) $(BUILD)/synth-ds 128 mtk_ds_top

# ----------------------------------------------------------------------------
# Layout, equivalence and gate-level simulation at PNR_CHANNELS
# ----------------------------------------------------------------------------
# Every step runs, and the report check fails on any step that left no result.
pnr:
	-$(MAKE) --no-print-directory -k pnr-synth pnr-layout pnr-equiv gate-sim
	python3 pnr/check_reports.py $(PNR_BUILD)

# Synthesis and the equivalence reference read one copy of the sources, so
# that edits made during a run cannot split them.
pnr-synth:
	rm -rf $(PNR_BUILD)/synth $(PNR_BUILD)/src
	mkdir -p $(PNR_BUILD)/synth $(PNR_BUILD)/src/dv/models $(PNR_BUILD)/src/syn
	cp -r rtl $(PNR_BUILD)/src/rtl
	cp dv/models/macros_blackbox.v $(PNR_BUILD)/src/dv/models/
	cp syn/mtk_top.sdc $(PNR_BUILD)/src/syn/
	$(PNR_SYNTH_CMD)

pnr-layout:
	rm -rf $(PNR_FLOW_DIR)
	$(PNR_LAYOUT_CMD)

pnr-equiv:
	$(PNR_EQUIV_CMD)

gate-sim:
	$(GATE_SIM_CMD)

clean:
	rm -rf $(BUILD)

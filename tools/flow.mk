# ============================================================================
# flow.mk : commands of the simulator, synthesis and equivalence tools
# ============================================================================

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
SIM_RUN        := python3 tools/run_tests.py
MUTANT_RUN     := python3 tools/run_mutants.py

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab_cmd        = gatesyn lint --top $(1) --rules chip --no-latches \
                  --ours dv/models/macros_blackbox.v --empty-blackboxes \
                  -f rtl/$(1).f

# ----------------------------------------------------------------------------
# Synthesis and timing
# ----------------------------------------------------------------------------
SYNTH_CMD       = gatesyn tools/synth.tcl

# ----------------------------------------------------------------------------
# Layout, whole top level at PNR_CHANNELS
# ----------------------------------------------------------------------------
PNR_CHANNELS   ?= 128
PNR_CORES      ?= 4
PNR_BUILD      := $(abspath $(BUILD)/pnr)
PNR_FLOW_DIR   := $(PNR_BUILD)/flow
PNR_LOGS       := $(PNR_FLOW_DIR)/logs/ihp-sg13g2/$(TOP)/base
PNR_RESULTS    := $(PNR_FLOW_DIR)/results/ihp-sg13g2/$(TOP)/base
PNR_NETLIST    := $(PNR_BUILD)/synth/$(TOP).v

PNR_SYNTH_CMD   = cd $(PNR_BUILD)/src && gatesyn $(abspath tools/pnr_synth.tcl) \
                  $(PNR_BUILD)/synth $(PNR_CHANNELS) $(PNR_CORES)
PNR_LAYOUT_CMD  = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                  DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(PNR_FLOW_DIR) \
                  NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(or $(shell command -v laypnr),laypnr-not-found) \
                  SYNTH_NETLIST_FILES=$(PNR_NETLIST) $(PNR_LOGS)/6_report.log
PNR_EQUIV_CMD   = tools/pnr_equiv.sh $(PNR_BUILD) $(PNR_CHANNELS) $(PNR_CORES) \
                  $(PNR_RESULTS)/6_final.v
GATE_SIM_CMD    = tools/gate_sim.sh $(PNR_BUILD) $(PNR_CHANNELS)

# ============================================================================
# config.mk : layout settings of mtk_rx_top on IHP SG13G2
# ============================================================================

PNR_DIR              := $(abspath $(dir $(DESIGN_CONFIG)))
PROJECT_DIR          := $(abspath $(PNR_DIR)/..)
SRAM_DIR             := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM               = ihp-sg13g2
export DESIGN_NAME            = mtk_rx_top
export DESIGN_NICKNAME        = mtk_rx_top
export SDC_FILE               = $(PROJECT_DIR)/syn/mtk_top.sdc
export ABC_CLOCK_PERIOD_IN_PS = 12716

# The netlist comes from the synthesis step beside the flow
export VERILOG_FILES          = $(PROJECT_DIR)/rtl/mtk_rx_top.v

# ----------------------------------------------------------------------------
# Corners and SRAM macros
# ----------------------------------------------------------------------------
# Every macro of the PDK is listed, so the wrapper may pick any of them.
export CORNERS                = slow fast
export ADDITIONAL_LEFS        = $(sort $(wildcard $(SRAM_DIR)/lef/RM_IHPSG13_*.lef))
export ADDITIONAL_GDS         = $(sort $(wildcard $(SRAM_DIR)/gds/RM_IHPSG13_*.gds))
export ADDITIONAL_SLOW_LIBS   = $(sort $(wildcard $(SRAM_DIR)/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))
export ADDITIONAL_FAST_LIBS   = $(sort $(wildcard $(SRAM_DIR)/lib/RM_IHPSG13_*_fast_1p32V_m55C.lib))
export ADDITIONAL_TYP_LIBS    = $(sort $(wildcard $(SRAM_DIR)/lib/RM_IHPSG13_*_typ_1p20V_25C.lib))

# ----------------------------------------------------------------------------
# Floorplan and power grid
# ----------------------------------------------------------------------------
export CORE_UTILIZATION       = 45
export CORE_ASPECT_RATIO      = 1
export MACRO_PLACE_HALO       = 20 20
export PDN_TCL                = $(PNR_DIR)/pdn.tcl

# ----------------------------------------------------------------------------
# Placement, clock tree and repair
# ----------------------------------------------------------------------------
export PLACE_DENSITY          = 0.55
export TNS_END_PERCENT        = 100
export SETUP_SLACK_MARGIN     = 0.05

# Hold is repaired to 0.5 ns on estimated parasitics, so that the routed
# design keeps the 0.2 ns that the report check asks. The extracted routes
# left up to 0.23 ns less hold slack than the estimate, mostly through skew.
export HOLD_SLACK_MARGIN      = 0.5

# Repair to 20 % inside the capacitance and slew limits, because routing
# added 0.02 pF to a bank write-buffer output repaired exactly to its limit
export CAP_MARGIN             = 20
export SLEW_MARGIN            = 20

# The reset is timed once repair_design has buffered it
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_DIR)/reset_timing.tcl
export PRE_CTS_TCL                      = $(PNR_DIR)/reset_timing.tcl

# ----------------------------------------------------------------------------
# Routing and reports
# ----------------------------------------------------------------------------
# Decap cells break rule M1.b of the PDK's DRC deck, so only fill cells fill.
export FILL_CELLS             = sg13g2_fill_1 sg13g2_fill_2
export POST_FINAL_REPORT_TCL  = $(PNR_DIR)/signoff_report.tcl

# ============================================================================
# mtk_top.sdc : clock and port timing of both Mintaka tops
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period 12.716
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]

# Hold takes a small uncertainty, because launch and capture share one clock
# edge. The routed design must keep at least 0.2 ns of hold slack over it at
# both corners, which the layout's report check enforces, to cover on-chip
# variation and parasitic error, since no derate is set.
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every bus port is registered on both sides at the integrating block, so
# 40 % of the period is left to it on the input side and 40 % on the output
# side. Hold is checked against a minimum of 10 %.
set input_ports [get_ports {s_axis_tdata* s_axis_tuser* s_axis_tvalid m_axis_tready s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set output_ports [get_ports {s_axis_tready m_axis_tdata* m_axis_tkeep* m_axis_tlast m_axis_tvalid s_apb_prdata* s_apb_pready s_apb_pslverr irq}]

set_input_delay  -clock clk -max [expr {0.40 * $clock_period}] $input_ports
set_input_delay  -clock clk -min [expr {0.10 * $clock_period}] $input_ports
set_output_delay -clock clk -max [expr {0.40 * $clock_period}] $output_ports
set_output_delay -clock clk -min [expr {0.10 * $clock_period}] $output_ports

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The synchronous reset reaches every register from one port and is not
# buffered before placement, so it is cut until the layout has buffered it.
# The layout's reset_timing.tcl then removes this false path, and the reset is
# timed with the same delays as a data input.
set_input_delay -clock clk -max [expr {0.40 * $clock_period}] [get_ports rst_n]
set_input_delay -clock clk -min [expr {0.10 * $clock_period}] [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# ----------------------------------------------------------------------------
# Loads and drives
# ----------------------------------------------------------------------------
set_load 0.02 [all_outputs]

# ============================================================================
# synth.tcl : synthesis and timing of mtk_rx_top at the slow corner
# ============================================================================
# Usage: gatesyn tools/synth.tcl OUTDIR [NUM_CHANNELS]

set out_dir [lindex $argv 0]
set channels [expr {[llength $argv] > 1 ? [lindex $argv 1] : 128}]
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# Libraries, macros last
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]
read_lef -tech $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef

# Design
set sources [list]
set list_file [open rtl/mtk_rx_top.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "+*" $line] && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list_file
read_rtl -top mtk_rx_top -include rtl -parameter NUM_CHANNELS=$channels \
  -empty_blackboxes dv/models/macros_blackbox.v {*}$sources
set_thread_count 8
set_design_rules -same_polarity
read_sdc syn/mtk_rx_top.sdc

synthesize -effort medium

# Reports
file mkdir $out_dir
write_netlist $out_dir/mtk_rx_top_$channels.v
report_cell_usage > $out_dir/cells_$channels.txt
report_design_area > $out_dir/area_$channels.txt
report_checks -path_count 20 > $out_dir/timing_$channels.txt
report_results > $out_dir/results_$channels.txt

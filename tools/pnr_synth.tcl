# ============================================================================
# pnr_synth.tcl : synthesis of mtk_rx_top at the layout's size
# ============================================================================
# Usage: gatesyn tools/pnr_synth.tcl OUTDIR NUM_CHANNELS THREADS

set out_dir  [file normalize [lindex $argv 0]]
set channels [lindex $argv 1]
set threads  [lindex $argv 2]
set pdk      $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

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
set_thread_count $threads
set_design_rules -same_polarity
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
read_sdc syn/mtk_top.sdc

# Netlist with the stage hints of the equivalence check
file mkdir $out_dir/stages
synthesize -effort medium -stages $out_dir/stages
write_netlist $out_dir/mtk_rx_top.v

# Reports
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_checks -path_count 20 > $out_dir/timing.txt
report_results > $out_dir/results.txt

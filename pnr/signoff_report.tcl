# ============================================================================
# signoff_report.tcl : routed figures for the report check
# ============================================================================

set reports $::env(REPORTS_DIR)
set out [open $reports/signoff_figures.txt w]
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Timing at each corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {name min_max} {setup_slack max hold_slack min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    puts $out [format "%-20s %-6s %10.4f" $name $corner $slack]
  }
  report_checks -path_delay max -corner $corner -group_path_count 20 -format end \
    > $reports/signoff_setup_$corner.txt
  report_checks -path_delay min -corner $corner -group_path_count 20 -format end \
    > $reports/signoff_hold_$corner.txt
  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    -fields {slew cap fanout} >> $reports/signoff_setup_$corner.txt
}

# Reset paths count only once the false path of the SDC is gone
set reset_paths [find_timing_paths -from [get_ports rst_n] -path_delay max]
if {[llength $reset_paths] == 0} {
  puts $out [format "%-20s %-6s %10s" reset_timed all no]
} else {
  set slack [sta::time_sta_ui [[lindex $reset_paths 0] slack]]
  puts $out [format "%-20s %-6s %10.4f" reset_setup_slack all $slack]
}

check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  -no_clock -loops > $reports/signoff_check_setup.txt

foreach check {max_slew max_capacitance max_fanout} {
  puts $out [format "%-20s %-6s %10d" ${check}_violations all \
    [sta::${check}_violation_count]]
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out [format "%-20s %-6s %10d" unrouted_nets all $unrouted]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
puts $out [format "%-20s %-6s %10d" standard_cells all $cells]
puts $out [format "%-20s %-6s %10d" macros all $macros]
puts $out [format "%-20s %-6s %10.0f" cell_area_um2 all $cell_area]
puts $out [format "%-20s %-6s %10.0f" core_area_um2 all $core_area]
puts $out [format "%-20s %-6s %10.1f" utilization_pct all [expr {100.0 * $cell_area / $core_area}]]
puts $out [format "%-20s %-6s %10s" die_um all \
  [format "%.0fx%.0f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]]
close $out

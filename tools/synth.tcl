# ============================================================================
# synth.tcl : synthesis and timing of a top at the slow corner
# ============================================================================
# Usage: gatesyn tools/synth.tcl OUTDIR [NUM_CHANNELS] [TOP]

set out_dir [lindex $argv 0]
set channels [expr {[llength $argv] > 1 ? [lindex $argv 1] : 128}]
set top [expr {[llength $argv] > 2 ? [lindex $argv 2] : "mtk_rx_top"}]
set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# ----------------------------------------------------------------------------
# Per-unit counts
# ----------------------------------------------------------------------------
# Cells, registers, macros and area of each instance of the top, with all
# the modules below it, read from the hierarchical netlist, and the worst
# slack and failing endpoints of each, read from the endpoint report.
proc module_total {module} {
  global own children
  set sum $own($module)
  foreach child $children($module) {
    set type [lindex $child 1]
    if {[info exists own($type)]} {
      set sum [lmap a $sum b [module_total $type] {expr {$a + $b}}]
    }
  }
  return $sum
}

proc report_units {netlist endpoints top} {
  global own children
  set file [open $endpoints]
  while {[gets $file line] >= 0} {
    if {[regexp {^Endpoint ([^,]+), slack ([-0-9.]+)} $line -> pin slack]} {
      set names [split $pin /]
      set unit [expr {[llength $names] > 2 ? [lindex $names 0] : "(top)"}]
      if {![info exists worst($unit)] || $slack < $worst($unit)} {
        set worst($unit) $slack
      }
      if {![info exists failing($unit)]} {
        set failing($unit) 0
      }
      if {$slack < 0} {
        incr failing($unit)
      }
    }
  }
  close $file

  foreach lib_cell [get_lib_cells *] {
    set cell_area([get_name $lib_cell]) [get_property $lib_cell area]
  }

  # Own cells of each module and its submodule instances
  set module ""
  set file [open $netlist]
  while {[gets $file line] >= 0} {
    if {[regexp {^module ([^ (]+)} $line -> module]} {
      set own($module) [list 0 0 0 0.0 0.0]
      set children($module) [list]
    } elseif {$module ne "" && [regexp {^  (\S+) (\S+) +\($} $line -> type instance]} {
      if {[info exists cell_area($type)]} {
        lassign $own($module) cells registers macros logic_area macro_area
        incr cells
        if {[string match "RM_*" $type]} {
          incr macros
          set macro_area [expr {$macro_area + $cell_area($type)}]
        } else {
          if {[regexp {^sg13g2_(s?df|dl)} $type]} {
            incr registers
          }
          set logic_area [expr {$logic_area + $cell_area($type)}]
        }
        set own($module) [list $cells $registers $macros $logic_area $macro_area]
      } else {
        lappend children($module) [list $instance $type]
      }
    }
  }
  close $file

  set format "%-16s %-18s %8s %9s %6s %12s %12s %12s %8s %7s"
  set lines [list [format $format Instance Module Cells Registers Macros \
    "Logic area" "Macro area" "Total area" "Worst" "Failing"]]
  set rows $children($top)
  lappend rows [list (top) $top]
  foreach row $rows {
    lassign $row instance type
    if {![info exists own($type)]} {
      continue
    }
    if {$instance eq "(top)"} {
      set counts $own($type)
    } else {
      set counts [module_total $type]
    }
    lassign $counts cells registers macros logic_area macro_area
    regsub {__.*} $type "" base
    set unit_worst "-"
    if {[info exists worst($instance)]} {
      set unit_worst [format %.3f $worst($instance)]
    }
    set unit_failing [expr {[info exists failing($instance)] ? $failing($instance) : 0}]
    lappend lines [format "%-16s %-18s %8d %9d %6d %12.1f %12.1f %12.1f %8s %7d" $instance \
      $base $cells $registers $macros $logic_area $macro_area \
      [expr {$logic_area + $macro_area}] $unit_worst $unit_failing]
  }
  set all_worst [format %.3f [lindex [lsort -real [lmap {unit slack} [array get worst] {set slack}]] 0]]
  set all_failing 0
  foreach unit [array names failing] {
    incr all_failing $failing($unit)
  }
  lassign [module_total $top] cells registers macros logic_area macro_area
  lappend lines [format "%-16s %-18s %8d %9d %6d %12.1f %12.1f %12.1f %8s %7d" Total "" \
    $cells $registers $macros $logic_area $macro_area [expr {$logic_area + $macro_area}] \
    $all_worst $all_failing]

  # Own cells of every instance of a module together, such as all multipliers
  foreach type [array names own] {
    regsub {__.*|\$.*} $type "" base
    if {![info exists by_module($base)]} {
      set by_module($base) [list 0 0 0 0 0.0 0.0]
    }
    set by_module($base) [lmap a $by_module($base) b [list 1 {*}$own($type)] {expr {$a + $b}}]
  }
  lappend lines "" [format "%-18s %9s %8s %9s %6s %12s" Module Instances Cells Registers \
    Macros "Logic area"]
  foreach base [lsort [array names by_module]] {
    lassign $by_module($base) instances cells registers macros logic_area
    lappend lines [format "%-18s %9d %8d %9d %6d %12.1f" $base $instances $cells $registers \
      $macros $logic_area]
  }
  return [join $lines "\n"]
}

# ----------------------------------------------------------------------------
# Libraries, macros last
# ----------------------------------------------------------------------------
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty [glob $pdk/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]
read_lef -tech $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set sources [list]
set list_file [open rtl/$top.f]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "+*" $line] && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list_file
read_rtl -top $top -include rtl -parameter NUM_CHANNELS=$channels \
  -empty_blackboxes dv/models/macros_blackbox.v {*}$sources
set_thread_count 8
set_design_rules -same_polarity

# Modules stay apart in the netlist for the per-unit counts, but logic is
# still optimised across their borders.
set_keep_hierarchy -all -across
read_sdc syn/mtk_top.sdc

# The netlist is built for 80 % of the period, because at the full period
# the build counts on the layout's repair and leaves ripple adders up to 2 ns
# short of the clock. The clock of the SDC is unchanged, and every report
# times against it.
set_layout_estimate -figures {aim 0.80}

synthesize -effort medium

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
file mkdir $out_dir
set netlist $out_dir/${top}_$channels.v
write_netlist $netlist
report_cell_usage > $out_dir/cells_$channels.txt
report_design_area > $out_dir/area_$channels.txt
report_checks -path_count 50 > $out_dir/timing_$channels.txt
set endpoints $out_dir/endpoints_$channels.txt
report_checks -path_count 1000000 -format end > $endpoints
report_results > $out_dir/results_$channels.txt

set units_file [open $out_dir/units_$channels.txt w]
puts $units_file [report_units $netlist $endpoints $top]
close $units_file

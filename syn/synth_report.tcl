# =============================================================================
# synth_report.tcl : size and slow-corner timing of a synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set design $::env(DESIGN_NAME)

# -----------------------------------------------------------------------------
# Cell count and area
# -----------------------------------------------------------------------------
set stat_file $::env(REPORTS_DIR)/synth_stat.txt
set stat_channel [open $stat_file r]
set stat_text [read $stat_channel]
close $stat_channel

# The netlist may keep hierarchy, so every module section is read and the
# totals are summed through the submodule counts.
set stat_module ""
set stat_state ""
set stat_modules {}
foreach line [split $stat_text "\n"] {
  if {[regexp {^=== (.*) ===$} $line -> name]} {
    set stat_module [expr {$name eq "design hierarchy" ? "" : $name}]
    set stat_state ""
    if {$stat_module ne ""} {
      lappend stat_modules $stat_module
      set local_cells($stat_module) 0
      set local_flops($stat_module) 0
      set local_macros($stat_module) 0
      set submodules($stat_module) {}
    }
    continue
  }
  if {$stat_module eq "" || ![regexp {^\s*(\d+)\s+(\S+)\s+(\S+)$} $line -> count -> name]} {
    continue
  }
  if {$name eq "cells" || $name eq "submodules"} {
    set stat_state $name
    if {$name eq "cells"} {
      set local_cells($stat_module) $count
    }
  } elseif {$stat_state eq "cells"} {
    if {[regexp {^(ASYNC_)?(DFF|SDF|DHL|DLL)} $name]} {
      incr local_flops($stat_module) $count
    } elseif {[string match fake* $name]} {
      incr local_macros($stat_module) $count
    }
  } elseif {$stat_state eq "submodules"} {
    lappend submodules($stat_module) $name $count
  }
}
if {[llength $stat_modules] == 0} {
  error "no module section in $stat_file"
}

proc module_total {name} {
  upvar #0 local_cells cells local_flops flops local_macros macros submodules subs totals totals
  if {[info exists totals($name)]} {
    return $totals($name)
  }
  if {![info exists cells($name)]} {
    error "submodule $name has no section in the statistics"
  }
  set total [list $cells($name) $flops($name) $macros($name)]
  foreach {sub count} $subs($name) {
    foreach {sub_cells sub_flops sub_macros} [module_total $sub] {}
    lset total 0 [expr {[lindex $total 0] + $count * $sub_cells}]
    lset total 1 [expr {[lindex $total 1] + $count * $sub_flops}]
    lset total 2 [expr {[lindex $total 2] + $count * $sub_macros}]
  }
  set totals($name) $total
  return $total
}

proc module_count {name count} {
  upvar #0 submodules subs instances instances
  if {![info exists instances($name)]} {
    set instances($name) 0
  }
  incr instances($name) $count
  foreach {sub sub_count} $subs($name) {
    module_count $sub [expr {$count * $sub_count}]
  }
}

set top_module ""
foreach name $stat_modules {
  if {[string trimleft $name "\\"] eq $::env(DESIGN_NAME)} {
    set top_module $name
  }
}
if {$top_module eq ""} {
  error "no section for $::env(DESIGN_NAME) in $stat_file"
}
module_count $top_module 1
foreach {cell_count flop_count macro_count} [module_total $top_module] {}

if {![regexp {Chip area for top module [^:]*:\s+([\d.]+)} $stat_text -> cell_area] &&
    ![regexp {Chip area for module [^:]*:\s+([\d.]+)} $stat_text -> cell_area]} {
  error "no chip area in $stat_file"
}

# -----------------------------------------------------------------------------
# Setup at WC
# -----------------------------------------------------------------------------
# Recovery checks wait for the placed netlist. Before placement the reset net
# is one unbuffered net with every flop on it, so its slew means nothing yet.
set sta_recovery_removal_checks_enabled 0

set scene [sta::find_scene WC]
if {$scene == "NULL" || $scene == ""} {
  error "no WC scene"
}
set setup_slack [sta::time_sta_ui [sta::worst_slack_scene $scene max]]
if {![string is double -strict $setup_slack]} {
  error "setup slack at WC is not a number: $setup_slack"
}

report_checks -path_delay max -scenes WC -format full_clock_expanded \
  -fields {fanout slew} -digits 1 -group_path_count 1
report_tns -max -digits 1

# -----------------------------------------------------------------------------
# Cells per module
# -----------------------------------------------------------------------------
# One line per kept module, counts per instance and including its submodules
foreach name [lsort $stat_modules] {
  if {![info exists instances($name)]} {
    continue
  }
  foreach {cells flops macros} [module_total $name] {}
  puts [format "QM_SYNTH_MODULE %-40s instances %3d cells %7d flops %6d logic %7d macros %2d" \
    [string trimleft $name "\\"] $instances($name) $cells $flops \
    [expr {$cells - $flops - $macros}] $macros]
}

set verdict [expr {$setup_slack < 0 ? "VIOLATED" : "MET"}]
puts [format "QM_SYNTH %s cells %d flops %d logic %d macros %d area_um2 %.1f wc_setup_slack_ps %.1f %s" \
  $design $cell_count $flop_count [expr {$cell_count - $flop_count - $macro_count}] \
  $macro_count $cell_area $setup_slack $verdict]

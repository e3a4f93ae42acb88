# =============================================================================
# top_sta.tcl : qm_top setup timing from unit netlists
# =============================================================================

set design qm_top

foreach lib $::env(QM_STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(QM_STA_NETLISTS) {
  read_verilog $netlist
}
link_design -no_black_boxes $design
read_sdc $::env(QM_STA_SDC)

# Recovery checks wait for the placed netlist, as in the unit reports,
# because the reset nets are not buffered before placement.
set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Units and glue
# -----------------------------------------------------------------------------
set unit_modules $::env(QM_STA_UNITS)
set units {}
set glue_cells {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set module [get_property $cell ref_name]
  if {[lsearch -exact $unit_modules $module] >= 0} {
    if {[info exists unit_of($module)]} {
      error "$module is instantiated twice"
    }
    set unit_of($module) $name
    lappend units $name
  } elseif {[get_property $cell is_hierarchical]} {
    error "$name of $module is neither a unit nor a library cell"
  } else {
    lappend glue_cells $cell
  }
}
foreach module $unit_modules {
  if {![info exists unit_of($module)]} {
    error "no instance of $module in $design"
  }
}

# Leaf cells of every unit, counted and put in a path group of their own.
# The counts filter by pattern, because get_cells with a filter on a list of
# objects takes quadratic time and did not finish on a million cells.
set flop_filter "(ref_name =~ DFF* || ref_name =~ SDF* || ref_name =~ DHL* || ref_name =~ DLL*)"
set macro_filter "ref_name =~ fake*"

proc leaf_count {hierarchy filter} {
  return [llength [get_cells {*}$hierarchy -quiet -filter "is_hierarchical == 0 && $filter" *]]
}

proc cell_count {hierarchy} {
  global flop_filter macro_filter
  return [list [leaf_count $hierarchy "ref_name =~ *"] [leaf_count $hierarchy $flop_filter] \
    [leaf_count $hierarchy $macro_filter]]
}

foreach unit $units {
  current_instance $unit
  set leaves [get_cells -hierarchical -quiet -filter "is_hierarchical == 0" *]
  set count($unit) [cell_count -hierarchical]
  current_instance
  if {[llength $leaves] == 0} {
    error "$unit has no leaf cells"
  }
  group_path -name $unit -from $leaves -to $leaves
}
set count(glue) [cell_count {}]
if {[lindex $count(glue) 0] != [llength $glue_cells]} {
  error "glue cell count [lindex $count(glue) 0] differs from [llength $glue_cells]"
}
group_path -name glue -from $glue_cells -to $glue_cells

# Paths from or to a port form their own groups. Whatever is left in the clock
# group therefore crosses the boundary of a unit.
group_path -name inputs -from [all_inputs -no_clocks]
group_path -name outputs -to [all_outputs]
set cross_group [get_full_name [get_clocks *]]
if {[llength $cross_group] != 1} {
  error "expected one clock, found $cross_group"
}

# -----------------------------------------------------------------------------
# Setup at WC
# -----------------------------------------------------------------------------
set setup_slack [worst_slack -max]
set tns [total_negative_slack -max]
foreach value [list $setup_slack $tns] {
  if {![string is double -strict $value]} {
    error "slack is not a number: $value"
  }
}

report_checks -path_delay max -group_path_count 1 -format full -fields {fanout} -digits 1

# -----------------------------------------------------------------------------
# Result lines
# -----------------------------------------------------------------------------
proc path_line {label group} {
  set path_ends [find_timing_paths -path_delay max -group_path_count 1 -path_group $group]
  if {[llength $path_ends] == 0} {
    puts "QM_TOP_PATH $label none"
    return
  }
  set path_end [lindex $path_ends 0]
  set start [get_full_name [[[$path_end path] start_path] pin]]
  set end [get_full_name [$path_end pin]]
  puts [format "QM_TOP_PATH %-14s slack_ps %9.1f from %s to %s" \
    $label [sta::time_sta_ui [$path_end slack]] $start $end]
}

foreach unit $units {
  path_line $unit $unit
}
path_line glue glue
path_line cross $cross_group
path_line inputs inputs
path_line outputs outputs

set module_of(glue) $design
foreach module $unit_modules {
  set module_of($unit_of($module)) $module
}

set total {0 0 0}
foreach unit [concat $units glue] {
  foreach {cells flops macros} $count($unit) {}
  puts [format "QM_TOP_UNIT %-14s %-14s cells %8d flops %7d logic %8d macros %3d" \
    $unit $module_of($unit) $cells $flops [expr {$cells - $flops - $macros}] $macros]
  set total [list [expr {[lindex $total 0] + $cells}] [expr {[lindex $total 1] + $flops}] \
    [expr {[lindex $total 2] + $macros}]]
}

foreach {cells flops macros} $total {}
set verdict [expr {$setup_slack < 0 ? "VIOLATED" : "MET"}]
puts [format "QM_TOP %s cells %d flops %d macros %d wc_setup_slack_ps %.1f wc_tns_ps %.1f %s" \
  $design $cells $flops $macros $setup_slack $tns $verdict]

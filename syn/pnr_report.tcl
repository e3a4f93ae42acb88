# =============================================================================
# pnr_report.tcl : routing and two-corner timing of a finished layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------
set spef_file $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef_file]} {
  error "no extracted parasitics in $spef_file"
}
set_propagated_clock [all_clocks]
read_spef $spef_file

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# -----------------------------------------------------------------------------
# Router DRC
# -----------------------------------------------------------------------------
set route_log $::env(LOG_DIR)/5_2_route.log
if {![file exists $route_log]} {
  error "no detailed route log $route_log"
}
set route_channel [open $route_log r]
set route_text [read $route_channel]
close $route_channel
set drc_counts [regexp -all -inline -line {Number of violations = (\d+)} $route_text]
if {[llength $drc_counts] == 0} {
  error "no violation count in $route_log"
}
set drc_violations [lindex $drc_counts end]

# -----------------------------------------------------------------------------
# Cells, area and utilization
# -----------------------------------------------------------------------------
# Fillers, tap cells and decaps are physical only and are not counted.
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] ne "CORE" && [$master getType] ne "BLOCK"} {
    continue
  }
  if {[string match "TAPCELL*" [$master getName]] || [string match "DECAP*" [$master getName]]} {
    continue
  }
  incr cells
  if {[$master getType] eq "BLOCK"} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
if {$cells == 0 || $core_area <= 0} {
  error "no cells or no core area in 6_final.odb"
}
set utilization [expr {100.0 * $cell_area / $core_area}]

# -----------------------------------------------------------------------------
# Setup, hold, recovery and removal at both corners
# -----------------------------------------------------------------------------
# Slack of a path end, in the user unit (ps)
proc qm_slack_ps {slack what} {
  if {![string is double -strict $slack]} {
    error "$what is not a number: $slack"
  }
  return $slack
}

set failures {}
set summary {}
set has_reset [expr {[llength [get_ports -quiet rst_n]] > 0}]
set timing_groups [lsearch -all -inline -not -exact [sta::path_group_names] asynchronous]
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  if {$scene eq "NULL" || $scene eq ""} {
    error "no $corner scene"
  }
  # Setup and hold leave out the asynchronous group, which follows.
  foreach {check min_max} {setup max hold min} {
    set ends [find_timing_paths -path_group $timing_groups -path_delay $min_max -scenes $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      error "no $check path at $corner"
    }
    set slack [qm_slack_ps [get_property [lindex $ends 0] slack] "$check slack at $corner"]
    lappend summary [format "%s_%s_ps %.1f" [string tolower $corner] $check $slack]
    if {$slack < 0} {
      lappend failures "$corner $check"
      report_checks -path_group $timing_groups -path_delay $min_max -scenes $corner \
        -format full_clock_expanded -fields {fanout slew cap} -digits 1
    }
  }

  # Recovery and removal are the asynchronous path group.
  foreach {check min_max} {recovery max removal min} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $min_max -scenes $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      if {$has_reset} {
        error "no $check check at $corner although the block has rst_n"
      }
      lappend summary [format "%s_%s_ps none" [string tolower $corner] $check]
      continue
    }
    set slack [qm_slack_ps [get_property [lindex $ends 0] slack] "$check slack at $corner"]
    lappend summary [format "%s_%s_ps %.1f" [string tolower $corner] $check $slack]
    if {$slack < 0} {
      lappend failures "$corner $check"
      report_checks -path_group asynchronous -path_delay $min_max -scenes $corner \
        -format full_clock_expanded -fields {fanout slew cap} -digits 1
    }
  }
}

if {$unrouted > 0} {
  lappend failures "unrouted nets"
}
if {$drc_violations > 0} {
  lappend failures "router DRC"
}

# -----------------------------------------------------------------------------
# Run time and peak memory of the flow
# -----------------------------------------------------------------------------
foreach name {QM_RUN_SECONDS QM_PEAK_KB} {
  if {![info exists ::env($name)] || ![string is integer -strict $::env($name)]} {
    error "no $name from the flow run"
  }
}
set run_minutes [expr {$::env(QM_RUN_SECONDS) / 60.0}]
set peak_gb [expr {$::env(QM_PEAK_KB) / 1048576.0}]

# -----------------------------------------------------------------------------
# Result line
# -----------------------------------------------------------------------------
set name $::env(DESIGN_NICKNAME)
set verdict [expr {[llength $failures] == 0 ? "PASS" : "FAIL"}]
puts [format "QM_PNR %s cells %d macros %d area_um2 %.1f util_pct %.1f unrouted %d drc %d %s run_min %.1f peak_gb %.2f %s" \
  $name $cells $macros $cell_area $utilization $unrouted $drc_violations [join $summary " "] \
  $run_minutes $peak_gb $verdict]
if {[llength $failures] > 0} {
  puts "QM_PNR $name failing: [join $failures {, }]"
  exit 1
}

# =============================================================================
# pnr_report.tcl : routing and two-corner timing of a finished layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set design $::env(DESIGN_NAME)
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
# Setup and hold at both corners
# -----------------------------------------------------------------------------
set failures {}
set summary {}
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  if {$scene eq "NULL" || $scene eq ""} {
    error "no $corner scene"
  }
  foreach {check min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    if {![string is double -strict $slack]} {
      error "$check slack at $corner is not a number: $slack"
    }
    lappend summary [format "%s_%s_ps %.1f" [string tolower $corner] $check $slack]
    if {$slack < 0} {
      lappend failures "$corner $check"
      report_checks -path_delay $min_max -scenes $corner -format full_clock_expanded \
        -fields {fanout slew cap} -digits 1
    }
  }
}

if {$unrouted > 0} {
  lappend failures "unrouted nets"
}
if {$drc_violations > 0} {
  lappend failures "router DRC"
}

set instances [llength [$block getInsts]]
set verdict [expr {[llength $failures] == 0 ? "PASS" : "FAIL"}]
puts [format "QM_PNR %s instances %d unrouted %d drc %d %s %s" \
  $design $instances $unrouted $drc_violations [join $summary " "] $verdict]
if {[llength $failures] > 0} {
  puts "QM_PNR $design failing: [join $failures {, }]"
  exit 1
}

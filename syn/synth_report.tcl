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

if {![regexp -line {^\s*(\d+)\s+\S+\s+cells$} $stat_text -> cell_count]} {
  error "no cell count in $stat_file"
}
if {![regexp {Chip area for (?:top )?module [^:]*:\s+([\d.]+)} $stat_text -> cell_area]} {
  error "no chip area in $stat_file"
}
set macro_count [llength [get_cells -quiet -filter "ref_name =~ fake*" *]]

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

set verdict [expr {$setup_slack < 0 ? "VIOLATED" : "MET"}]
puts [format "QM_SYNTH %s cells %d macros %d area_um2 %.1f wc_setup_slack_ps %.1f %s" \
  $design $cell_count $macro_count $cell_area $setup_slack $verdict]

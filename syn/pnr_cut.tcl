# =============================================================================
# pnr_cut.tcl : cut the cells left out of a layout block
# =============================================================================

# Each net a cut cell drives becomes an input of the block, and each net it
# reads becomes an output. A net between two cut cells stays an input with
# no load. Nets are exposed whole, so a cut output must not share its wire
# with a driver inside the block.
set top $::env(DESIGN_NAME)

foreach pattern $::env(QM_PNR_CUT) {
  set cells [tee -q -s result.string select -list $top/$pattern]
  if {[string trim $cells] eq ""} {
    error "no cell $pattern in $top"
  }
}

set cut [join [lmap pattern $::env(QM_PNR_CUT) {string cat $top/$pattern}] " "]
select -set qm_cut {*}$cut
select -set qm_driven @qm_cut %co w:* %i
select -set qm_read @qm_cut %ci w:* %i @qm_driven %d

expose -input @qm_driven
expose @qm_read
delete @qm_cut
select -clear

# =============================================================================
# pnr_cut.tcl : cut the cells left out of a layout block
# =============================================================================

# Each net a cut cell drives becomes an input of the block, and each net it
# reads becomes an output. Nets are exposed whole, so a cut output must not
# share its wire with a driver inside the block.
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

# A cut output that is also an output of the block would become an inout,
# which global routing cannot take. It gets an input of its own, and the
# output is assigned from it, so synthesis places a buffer between them.
select -set qm_through @qm_driven o:* %i
set through {}
foreach path [split [string trim [tee -q -s result.string select -list @qm_through]] "\n"] {
  set path [string trim $path]
  if {$path eq ""} continue
  set name [lindex [split $path /] end]
  set width 1
  regexp {wire width (\d+)} [tee -q -s result.string dump $path] -> width
  add -input ${name}_cut $width $top
  lappend through $name
}
select -set qm_driven @qm_driven @qm_through %d

# A net between two cut cells that nothing else in the block touches, under
# its own name or an alias, and that is no output of the block, is left out.
# It runs between the two blocks at the level above and is timed by their
# budgets, and as a port of this block it would only take a pin.
select -set qm_inner $top/c:* @qm_cut %d
select -set qm_touched @qm_inner %x w:* %i $top/o:* %u %a
select -set qm_driven @qm_driven @qm_touched %i

expose -input @qm_driven
expose @qm_read
delete @qm_cut
select -clear

yosys cd $top
foreach name $through {
  connect -set $name ${name}_cut
}
yosys cd ..

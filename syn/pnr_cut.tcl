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

# -----------------------------------------------------------------------------
# Unnamed wires on cut pins
# -----------------------------------------------------------------------------
# expose makes ports of public wires only, and an element of an unpacked
# array reaches a cut pin on an unnamed wire (the output of a memory read).
# Each unnamed wire on a cut pin is renamed <cell>_<pin> after the first cut
# pin it meets, with cells and then pins in name order, every character other
# than a letter, digit or underscore made an underscore, and _2, _3 and so on
# appended while the name is taken. syn/port_budgets.py names them the same.
set taken [dict create]
foreach path [split [string trim [tee -q -s result.string select -list $top/w:*]] "\n"] {
  dict set taken [string range [string trim $path] [string length $top/] end] 1
}

set cut_pins {}
set cell ""
foreach line [split [tee -q -s result.string dump {*}$cut] "\n"] {
  set words [regexp -all -inline {\S+} $line]
  switch -- [lindex $words 0] {
    cell {
      set cell [string range [lindex $words 2] 1 end]
    }
    end {
      set cell ""
    }
    connect {
      if {$cell ne ""} {
        lappend cut_pins [list $cell [string range [lindex $words 1] 1 end] [lrange $words 2 end]]
      }
    }
  }
}
set cut_pins [lsort -index 0 [lsort -index 1 $cut_pins]]

set renamed [dict create]
foreach cut_pin $cut_pins {
  lassign $cut_pin cell pin signal
  foreach token $signal {
    if {[string index $token 0] ne "\$" || [dict exists $renamed $token]} {
      continue
    }
    set base [regsub -all {[^A-Za-z0-9_]} ${cell}_$pin _]
    set name $base
    set suffix 2
    while {[dict exists $taken $name]} {
      set name ${base}_$suffix
      incr suffix
    }
    dict set taken $name 1
    dict set renamed $token $name
  }
}
if {[dict size $renamed] > 0} {
  yosys cd $top
  dict for {old new} $renamed {
    yosys rename $old $new
  }
  yosys cd ..
}

select -set qm_cut {*}$cut
select -set qm_driven @qm_cut %co w:* %i
select -set qm_read @qm_cut %ci w:* %i @qm_driven %d

# -----------------------------------------------------------------------------
# Ports that only cut cells touch
# -----------------------------------------------------------------------------
# With QM_PNR_CUT_PORTS=drop, a port of the module that no cell of the block
# touches, under its own name or an alias, is no port of the block. Such a
# port runs between the cut blocks and the level above, and as a pin here it
# would only set the die. Without it the ports of the module all stay, so the
# blocks laid out before the setting keep their netlists.
set drop_ports [expr {[info exists ::env(QM_PNR_CUT_PORTS)] ? $::env(QM_PNR_CUT_PORTS) : ""}]
if {$drop_ports eq "drop"} {
  select -set qm_inner $top/c:* @qm_cut %d
  select -set qm_unused $top/x:* @qm_inner %x w:* %i %a %d
  select -set qm_driven @qm_driven @qm_unused %d
  select -set qm_read @qm_read @qm_unused %d
} elseif {$drop_ports ne ""} {
  error "QM_PNR_CUT_PORTS is $drop_ports, not drop"
}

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
if {$drop_ports eq "drop"} {
  delete -port @qm_unused
}
select -clear

yosys cd $top
foreach name $through {
  connect -set $name ${name}_cut
}
yosys cd ..

# =============================================================================
# port_budgets.tcl : timing at the hierarchical pins of a unit netlist
# =============================================================================

set design $::env(QM_UNIT)

foreach lib $::env(QM_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(QM_NETLIST)
link_design $design
read_sdc $::env(QM_STA_SDC)

# As in the unit report, recovery waits for the placed netlist.
set sta_recovery_removal_checks_enabled 0

set clocks [get_clocks *]
if {[llength $clocks] != 1} {
  error "expected one clock, found [llength $clocks]"
}
set clock_ports [lmap port [get_property $clocks sources] {get_full_name $port}]
puts "C [get_property $clocks period]"

# -----------------------------------------------------------------------------
# Timed leaf pins and the edges between them
# -----------------------------------------------------------------------------
# Each timed pin is written once with a number, its latest arrival and its
# worst slack, then every edge between two timed pins that carries data: a
# wire (w), a cell arc (c) or a launch from a clock pin (s). Timing checks and
# disabled edges are left out. syn/port_budgets.py follows the latest
# arrivals back to a start point and the earliest required times on to an end
# point, which gives the worst path through any pin in one pass.
proc max_arrival {pin} {
  set rise [get_property $pin arrival_max_rise]
  set fall [get_property $pin arrival_max_fall]
  return [expr {$rise > $fall ? $rise : $fall}]
}

set pins {}
set instances [sta::leaf_instance_iterator]
while {[$instances has_next]} {
  set instance_pins [[$instances next] pin_iterator]
  while {[$instance_pins has_next]} {
    lappend pins [$instance_pins next]
  }
  $instance_pins finish
}
$instances finish
set port_pins [[sta::top_instance] pin_iterator]
while {[$port_pins has_next]} {
  lappend pins [$port_pins next]
}
$port_pins finish

set vertex_number [dict create]
set vertices {}
foreach pin $pins {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack] || abs($slack) >= 1e6} {
    continue
  }
  foreach vertex [$pin vertices] {
    if {$vertex eq "NULL" || [dict exists $vertex_number $vertex]} {
      continue
    }
    set number [dict size $vertex_number]
    dict set vertex_number $vertex $number
    lappend vertices $vertex
    puts "V $number [get_full_name $pin] [max_arrival $pin] $slack"
  }
}

foreach vertex $vertices {
  set number [dict get $vertex_number $vertex]
  set edges [$vertex out_edge_iterator]
  while {[$edges has_next]} {
    set edge [$edges next]
    set sink [$edge to]
    if {![dict exists $vertex_number $sink] || [$edge is_disabled_loop] || [$edge is_disabled_constraint]} {
      continue
    }
    set role [$edge role]
    if {$role eq "wire"} {
      set kind w
    } elseif {$role in {"combinational" "Latch D to Q" "tristate enable" "tristate disable"}} {
      set kind c
    } elseif {$role in {"Reg Clk to Q" "Reg Set/Clr" "Latch En to Q"}} {
      set kind s
    } else {
      continue
    }
    puts "E $number [dict get $vertex_number $sink] $kind"
  }
  $edges finish
}

# -----------------------------------------------------------------------------
# Pins of every kept instance
# -----------------------------------------------------------------------------
# Each line names a hierarchical pin and the driver of its net.
foreach instance [get_cells -hierarchical -filter "is_hierarchical == 1" *] {
  set instance_name [get_full_name $instance]
  foreach pin [get_pins -of_objects $instance] {
    set pin_name [string range [get_full_name $pin] [string length $instance_name/] end]
    if {[lsearch -exact $clock_ports $pin_name] >= 0} {
      continue
    }
    set driver ""
    set connected [$pin connected_pin_iterator]
    while {[$connected has_next]} {
      set other [$connected next]
      if {([$other is_leaf] || [$other is_top_level_port]) && [$other is_driver]} {
        set driver $other
      }
    }
    $connected finish
    if {$driver ne ""} {
      puts "H $instance_name $pin_name [get_property $pin direction] [get_full_name $driver]"
    }
  }
}

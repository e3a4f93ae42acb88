# Elaboration check: read the design, flatten, and fail on latches,
# combinational loops, undriven or multiply driven nets.
yosys -import
set top $::env(TOPMOD)
proc read_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} { continue }
    if {[string range $line 0 2] eq "-f "} {
      set files [concat $files [read_list [string trim [string range $line 3 end]]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}
set flist [read_list rtl/qm.f]
read_slang -Irtl/include --top $top {*}$flist
hierarchy -check -top $top
yosys proc
flatten
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
check -assert -noinit

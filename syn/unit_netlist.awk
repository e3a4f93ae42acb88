# =============================================================================
# unit_netlist.awk : unit netlist with its submodules renamed
# =============================================================================

# Run as: awk -v unit=qm_xxx -f unit_netlist.awk netlist.v netlist.v
# Every module other than the unit itself gets the prefix "<unit>__", so the
# netlists of all units can be linked together without a name clash.

function module_name(line,    fields, name) {
  split(line, fields, " ")
  name = fields[2]
  if (substr(name, 1, 1) != "\\") {
    sub(/\(.*/, "", name)
  }
  return name
}

function prefixed(name) {
  if (substr(name, 1, 1) == "\\") {
    return "\\" unit "__" substr(name, 2)
  }
  return unit "__" name
}

function replace_at(line, old, new,    start) {
  start = index(line, old)
  return substr(line, 1, start - 1) new substr(line, start + length(old))
}

# -----------------------------------------------------------------------------
# First pass: module names
# -----------------------------------------------------------------------------
FNR == 1 {
  pass++
}

pass == 1 && /^module / {
  name = module_name($0)
  if (name == unit) {
    found_unit = 1
  } else {
    renamed[name] = 1
  }
  next
}

pass == 1 {
  next
}

# -----------------------------------------------------------------------------
# Second pass: definitions and instances
# -----------------------------------------------------------------------------
/^module / {
  name = module_name($0)
  if (name in renamed) {
    $0 = replace_at($0, name, prefixed(name))
  }
}

/^  [^ ]/ && ($1 in renamed) {
  $0 = replace_at($0, $1, prefixed($1))
}

{
  print
}

END {
  if (!found_unit) {
    print "no module " unit " in the netlist" > "/dev/stderr"
    exit 1
  }
}

#!/bin/bash
# =============================================================================
# pnr_die.sh : die of a layout block from its pins and cells
# =============================================================================
# Usage: pnr_die.sh <netlist> <synth_stat.txt> <module> <output.mk>
set -euo pipefail

netlist=$1
stat=$2
module=$3
output=$4

# Die sizing rules
utilization=0.40
pin_pitch=0.100
margin=2
minimum_side=20

# Port bits of the top module
pins=$(awk -v top="$module" '
  $1 == "module" { name = $2; sub(/\(.*/, "", name); inside = (name == top) }
  inside && ($1 == "input" || $1 == "output" || $1 == "inout") {
    width = 1
    if (match($0, /\[ *-?[0-9]+ *: *-?[0-9]+ *\]/)) {
      range = substr($0, RSTART + 1, RLENGTH - 2)
      split(range, bounds, ":")
      width = bounds[1] - bounds[2]
      width = (width < 0 ? -width : width) + 1
    }
    bits += width
  }
  inside && $1 == "endmodule" { inside = 0 }
  END { print bits + 0 }' "$netlist")

area=$(sed -n 's/^ *Chip area for \(top \)\?module .*: *\([0-9.]*\)$/\2/p' "$stat" | tail -1)
if [ "$pins" -le 0 ] || [ -z "$area" ]; then
  echo "pnr_die: no port or area figure for $module in $netlist and $stat" >&2
  exit 1
fi

# A square core large enough for the cells at the target utilization, and
# a die edge long enough for every pin. Two layers three tracks apart give
# about 0.084 um of edge per pin slot, and 0.1 um leaves a sixth free.
read -r side reason < <(awk -v area="$area" -v pins="$pins" -v util="$utilization" \
  -v pitch="$pin_pitch" -v margin="$margin" -v minimum="$minimum_side" 'BEGIN {
    by_cells = sqrt(area / util)
    by_pins = pins * pitch / 4 - 2 * margin
    side = by_cells > by_pins ? by_cells : by_pins
    side = side > minimum ? side : minimum
    printf "%d %s\n", int(side) + 1, (by_pins > by_cells ? "pins" : "cells")
  }')
die=$((side + 2 * margin))

cat > "$output" <<END
# Die of $module from syn/pnr_die.sh: $pins pins, $area um2 of cells, sized by $reason
export DIE_AREA  = 0 0 $die $die
export CORE_AREA = $margin $margin $((die - margin)) $((die - margin))
END
cat "$output"

#!/bin/bash
# =============================================================================
# pnr_die.sh : die of a layout block from its pins and cells
# =============================================================================
# Usage: pnr_die.sh <netlist> <synth_stat.txt> <module> <output.mk> [macro LEF ...]
set -euo pipefail

netlist=$1
stat=$2
module=$3
output=$4
shift 4
lefs=("$@")

# Die sizing rules
utilization=0.40
pin_pitch=0.100
margin=2
minimum_side=20
macro_halo=4
macro_fill=0.70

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

# Macros of the flat netlist, with their size from the LEF files
read -r macros macro_area padded_area < <(awk -v halo="$macro_halo" '
  FNR == 1 { lef = (FILENAME != ARGV[ARGC - 1]) }
  lef && $1 == "MACRO" { name = $2 }
  lef && $1 == "SIZE" && name != "" { width[name] = $2; height[name] = $4; name = "" }
  !lef && ($1 in width) && $2 != "(" {
    count++
    raw += width[$1] * height[$1]
    padded += (width[$1] + 2 * halo) * (height[$1] + 2 * halo)
  }
  END { printf "%d %.3f %.3f\n", count, raw, padded }' "${lefs[@]}" "$netlist")

# A square core large enough for the cells at the target utilization, and
# a die edge long enough for every pin. Two layers three tracks apart give
# about 0.084 um of edge per pin slot, and 0.1 um leaves a sixth free.
#
# A macro is counted with its halo, at 70 percent of the core, apart from the
# standard cells. A register file has all its 210 pins on one M4 edge and
# blocks M1 to M4, so two macros side by side need a channel wider than two
# 2 um halos for those pins to escape. The macro halo is raised to match.
read -r side reason < <(awk -v area="$area" -v pins="$pins" -v util="$utilization" \
  -v pitch="$pin_pitch" -v margin="$margin" -v minimum="$minimum_side" \
  -v macro_area="$macro_area" -v padded_area="$padded_area" -v fill="$macro_fill" 'BEGIN {
    by_cells = sqrt((area - macro_area) / util + padded_area / fill)
    by_pins = pins * pitch / 4 - 2 * margin
    side = by_cells > by_pins ? by_cells : by_pins
    side = side > minimum ? side : minimum
    printf "%d %s\n", int(side) + 1, (by_pins > by_cells ? "pins" : "cells")
  }')
die=$((side + 2 * margin))

cat > "$output" <<END
# Die of $module from syn/pnr_die.sh: $pins pins, $area um2 of cells, $macros macros, sized by $reason
export DIE_AREA  = 0 0 $die $die
export CORE_AREA = $margin $margin $((die - margin)) $((die - margin))
END
if [ "$macros" -gt 0 ]; then
  echo "export MACRO_PLACE_HALO = $macro_halo $macro_halo" >> "$output"
fi
cat "$output"

#!/bin/bash
# =============================================================================
# pnr_table.sh : table of every layout block from its last run
# =============================================================================
# Usage: pnr_table.sh [results folder]
set -uo pipefail

results=${1:-build/pnr/results/asap7}

# Blocks of the list in queue order, then any other block with results
{
  awk '!/^#/ && NF { print $1 }' syn/pnr_blocks.txt
  for base in "$results"/*/base; do
    [ -f "$base/qm_pnr.source_hash" ] && basename "$(dirname "$base")"
  done | grep -vxF -f <(awk '!/^#/ && NF { print $1 }' syn/pnr_blocks.txt)
  true
} | while read -r block; do
  base=$results/$block/base
  line=$(cat "$base/qm_pnr.txt" 2>/dev/null)
  commit=$(cut -c1-7 "$base/qm_pnr.commit" 2>/dev/null)
  if [ -z "$line" ] && [ -d "$base" ]; then
    line="QM_PNR $block running"
  fi
  echo "$block ${commit:--} ${line:-QM_PNR $block not_run}"
done | awk '
  function value(key,   i) {
    for (i = 4; i < NF; i++) if ($i == key) return $(i + 1)
    return "-"
  }
  function worst(a, b) {
    if (a == "-" || a == "none") return b
    if (b == "-" || b == "none") return a
    return (a + 0 < b + 0) ? a : b
  }
  BEGIN {
    rule = "===================== ======= ====== ========= ===== ======== ===== ======== ======== ======== ======== ========= ========= ===== ===== ======= ======"
    print rule
    printf "%-21s %-7s %-6s %-9s %-5s %-8s %-5s %-8s %-8s %-8s %-8s %-9s %-9s %-5s %-5s %-7s %s\n", \
      "Block", "Cells", "Macros", "Area um2", "Util", "Unrouted", "DRC", "WC setup", "WC hold", \
      "BC setup", "BC hold", "Recovery", "Removal", "Min", "GB", "RTL", "Result"
    print rule
  }
  {
    block = $1; commit = $2
    result = $NF
    if (result == "not_run" || result == "running") {
      printf "%-21s %-7s %-6s %-9s %-5s %-8s %-5s %-8s %-8s %-8s %-8s %-9s %-9s %-5s %-5s %-7s %s\n", \
        block, "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", \
        (result == "not_run" ? "not run" : "running")
      next
    }
    if (value("cells") == "-") {
      reason = "-"
      for (i = 4; i < NF; i++) if ($i == "FAIL") { reason = $(i + 1); break }
      sub(/,$/, "", reason)
      printf "%-21s %-7s %-6s %-9s %-5s %-8s %-5s %-8s %-8s %-8s %-8s %-9s %-9s %-5s %-5s %-7s %s\n", \
        block, "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", commit, "FAIL (" reason ")"
      next
    }
    printf "%-21s %-7s %-6s %-9s %-5s %-8s %-5s %-8s %-8s %-8s %-8s %-9s %-9s %-5s %-5s %-7s %s\n", \
      block, value("cells"), value("macros"), value("area_um2"), value("util_pct"), value("unrouted"), \
      value("drc"), value("wc_setup_ps"), value("wc_hold_ps"), value("bc_setup_ps"), value("bc_hold_ps"), \
      worst(value("wc_recovery_ps"), value("bc_recovery_ps")), \
      worst(value("wc_removal_ps"), value("bc_removal_ps")), value("run_min"), value("peak_gb"), \
      commit, result
  }
  END { print rule }'

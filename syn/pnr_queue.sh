#!/bin/bash
# =============================================================================
# pnr_queue.sh : lay out the blocks of the partition as a queue
# =============================================================================
# Usage: pnr_queue.sh [block ...]
# Without blocks, every block of syn/pnr_blocks.txt is taken in its order.
set -uo pipefail

jobs=${PNR_JOBS:-2}
budget=${PNR_MEMORY_GB:-14}
cores=${NUM_CORES:-2}
alone_cores=${PNR_ALONE_CORES:-$((cores * 2))}
logs=build/pnr/queue
mkdir -p "$logs"

if [ $# -gt 0 ]; then
  blocks=("$@")
else
  mapfile -t blocks < <(awk '!/^#/ && NF { print $1 }' syn/pnr_blocks.txt)
fi

# A block without a line is a whole module, and is given a large estimate.
memory_of() {
  awk -v block="$1" '$1 == block { estimate = $3 } END { print estimate ? estimate : 12 }' syn/pnr_blocks.txt
}

# Running flows by process id, with their block and memory estimate
declare -A running_block=() running_memory=()

reap() {
  local pid
  for pid in "${!running_block[@]}"; do
    if ! kill -0 "$pid" 2>/dev/null; then
      wait "$pid"
      local status=$?
      local block=${running_block[$pid]}
      echo "$(date -u +%H:%M) pnr queue: $block done, status $status"
      unset "running_block[$pid]" "running_memory[$pid]"
    fi
  done
}

used_memory() {
  local total=0 pid
  for pid in "${!running_memory[@]}"; do
    total=$((total + running_memory[$pid]))
  done
  echo $total
}

# A block starts when a slot is free and its estimate fits beside the
# flows already running. The queue keeps its order.
for block in "${blocks[@]}"; do
  memory=$(memory_of "$block")
  while true; do
    reap
    count=${#running_block[@]}
    if [ "$count" -eq 0 ] || { [ "$count" -lt "$jobs" ] && [ $(($(used_memory) + memory)) -le "$budget" ]; }; then
      break
    fi
    sleep 20
  done
  # A block above the budget runs alone, so it takes the cores of both slots
  block_cores=$cores
  [ "$memory" -gt "$budget" ] && block_cores=$alone_cores
  echo "$(date -u +%H:%M) pnr queue: $block started, estimate $memory GB, $block_cores cores, log $logs/$block.log"
  NUM_CORES=$block_cores syn/pnr_block.sh "$block" skip > "$logs/$block.log" 2>&1 &
  running_block[$!]=$block
  running_memory[$!]=$memory
done

while [ ${#running_block[@]} -gt 0 ]; do
  sleep 20
  reap
done

syn/pnr_table.sh || true

# Every block of the queue must have passed in its last run.
failed=()
for block in "${blocks[@]}"; do
  grep -q " PASS$" "build/pnr/results/asap7/$block/base/qm_pnr.txt" 2>/dev/null || failed+=("$block")
done
if [ ${#failed[@]} -gt 0 ]; then
  echo "pnr queue: not passed ${failed[*]}"
  exit 1
fi
echo "pnr queue: every block passed"

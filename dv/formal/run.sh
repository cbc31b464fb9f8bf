#!/usr/bin/env bash
# Usage: dv/formal/run.sh [SBY:TASK ...]   runs the SymbiYosys tasks, all of them by default
set -euo pipefail

tasks=(
  fifo_order:fifo3_prove
  fifo_order:fifo4_prove
  fifo_order:skid_prove
  fifo_order:fifo3_cover
  fifo_order:fifo4_cover
  fifo_order:skid_cover
  credit:prove
  credit:cover
  credit_return:prove
  credit_return:cover
  replay_window:depth4_prove
  replay_window:depth128_prove
  replay_window:lanes8_prove
  replay_window:lanes16_prove
  replay_window:depth4_cover
  replay_data:prove
  replay_data:cover
  replay_rx:prove
  replay_rx:cover
  axi_order:tags_prove
  axi_order:order_prove
  axi_order:tags_cover
  axi_order:order_cover
  queue_order:axi_rsp_prove
  queue_order:coh_data_prove
  queue_order:coh_req_prove
  queue_order:rxbuf_prove
  queue_order:axi_rsp_cover
  queue_order:rxbuf_cover
  sideband:prove
  sideband:cover
)
(($# > 0)) && tasks=("$@")

# A task still running after this many seconds fails.
timeout_seconds=${FORMAL_TIMEOUT:-600}

command -v sby >/dev/null || { echo "sby not found"; exit 1; }

build=build/formal
mkdir -p "$build"
passed=0
failed=0

for entry in "${tasks[@]}"; do
  file=${entry%%:*}
  task=${entry#*:}
  dir=$build/${file}_$task
  log=$dir.log
  start=$(date +%s)

  # sby exits 0 only on PASS, but the status line is what counts: a timeout, an
  # error or an undecided induction is a failure.
  status=0
  timeout "$timeout_seconds" sby -f "dv/formal/$file.sby" "$task" -d "$dir" >"$log" 2>&1 || status=$?
  wall=$(($(date +%s) - start))
  if grep -q 'DONE (PASS, rc=0)' "$log"; then
    if grep -q 'reached cover statement' "$log"; then
      covers=$(grep -c 'reached cover statement' "$log")
      deepest=$(grep -o 'reached cover statement.* step [0-9]*' "$log" | sed 's/.* step //' | sort -n | tail -n 1)
      how="$covers covers reached, deepest at step $deepest"
    else
      how=$(grep -o -m 1 -E 'successful proof by [a-z -]+' "$log" || true)
    fi
    echo "PASS $file $task: $how (wall $wall s)"
    passed=$((passed + 1))
  else
    echo "FAIL $file $task (wall $wall s, see $log)"
    ((status == 124)) && echo "  stopped after $timeout_seconds s"
    grep -E 'failed assertion|unreached cover|DONE' "$log" | sed 's/^SBY [0-9:]* //' | head -n 4 || true
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed"
((failed == 0))

#!/usr/bin/env bash
# Usage: run_tests.sh BUILD_DIR BENCH=BINARY... -- BENCH:TEST:SEED...
set -u

build=$1
shift
declare -A binary
while [[ $# -gt 0 && $1 != -- ]]; do
  binary[${1%%=*}]=${1#*=}
  shift
done
shift
tests=("$@")

known_file=dv/known_issues.txt
results=$build/test_results.txt
jobs=${TEST_JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-1200}

# ONE TEST
# A test passes when its binary exits with status 0 and prints TEST PASSED.
run_one() {
  local entry=$1 bench test seed bin log
  IFS=: read -r bench test seed <<<"$entry"
  bin=${binary[$bench]:-}
  log=$build/$bench/logs/${test}_${seed}.log
  mkdir -p "$(dirname "$log")"
  rm -f "${log%.log}".dat "${log%.log}".*.dat
  if [[ -z $bin || ! -x $bin ]]; then
    echo "bench $bench did not build" >"$log"
    echo FAIL >"$log.status"
    return
  fi
  if timeout "$limit" "$bin" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+"${log%.log}.dat" >"$log" 2>&1 &&
    grep -q '^TEST PASSED' "$log"; then
    echo PASS >"$log.status"
  else
    echo FAIL >"$log.status"
  fi
}

is_known() {
  local entry=$1
  [[ -f $known_file ]] || return 1
  awk -v full="$entry" -v short="${entry%:*}" \
    '$1 !~ /^#/ && ($1 == full || $1 == short) { found = 1 } END { exit !found }' "$known_file"
}

# RUN
for entry in "${tests[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  run_one "$entry" &
done
wait

# REPORT
: >"$results"
passed=0
failed=0
new_failures=0
failures=()
for entry in "${tests[@]}"; do
  IFS=: read -r bench test seed <<<"$entry"
  log=$build/$bench/logs/${test}_${seed}.log
  status=$(cat "$log.status" 2>/dev/null || echo FAIL)
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if is_known "$entry"; then
      status=KNOWN
      failures+=("known  $entry")
    else
      new_failures=$((new_failures + 1))
      failures+=("failed $entry  ($log)")
    fi
  fi
  printf '%-6s %s\n' "$status" "$entry" | tee -a "$results"
done

# Figures measured by the tests, against their targets
for entry in "${tests[@]}"; do
  IFS=: read -r bench test seed <<<"$entry"
  grep -h '^MEASURE' "$build/$bench/logs/${test}_${seed}.log" 2>/dev/null |
    sed "s/^MEASURE /MEASURE $bench:/"
done | tee -a "$results"

for line in "${failures[@]}"; do
  echo "$line"
done
echo "$passed passed, $failed failed"

[[ ${#tests[@]} -gt 0 && $new_failures -eq 0 ]]

#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [ID...]   (no ID: every row that is enabled or waived)
set -u

table=dv/mutants/mutants.tsv
out=build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}
# Unit bench models compile without optimization. Their tests run for seconds, so the compile
# takes most of a mutant's time, and -O0 cuts it by about a third. Link tests run for minutes
# and keep the usual flags, and so does the register bench, whose counter_saturate test runs
# 16.8 million cycles (about 8 minutes at -O0 on a loaded machine, against the time limit).
unit_opt=${MUTANT_MODEL_OPT:-OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0}
((jobs < 1)) && jobs=1

# ROWS
declare -A row_unit row_file row_line row_old row_new row_test row_status
ids=()
while IFS=$'\t' read -r id unit file line kind operator old new test status; do
  [[ $id == \#* || $id == id || -z $id ]] && continue
  if [[ $# -gt 0 ]]; then
    [[ " $* " == *" $id "* ]] || continue
  elif [[ $status != enabled && $status != waived* ]]; then
    continue
  fi
  ids+=("$id")
  row_unit[$id]=$unit
  row_file[$id]=$file
  row_line[$id]=$line
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test
  row_status[$id]=$status
done <"$table"

if [[ ${#ids[@]} -eq 0 ]]; then
  echo "no mutant rows to run"
  exit 1
fi

waived=$(awk -F'\t' '$10 ~ /^waived/' "$table" | wc -l)
if ((waived > 2)); then
  echo "$waived rows are waived, at most 2 may be"
  exit 1
fi

# ONE TREE
# The whole tree is copied so that every bench.mk builds unchanged from its own paths.
make_tree() {
  local dir=$1 bench=$2
  rm -rf "$dir"
  mkdir -p "$dir/tree/build/$bench"
  cp -r Makefile rtl dv syn sw "$dir/tree/"
}

build_bench() {
  local dir=$1 bench=$2 flags=()
  case $bench in
    link | link_small | regs | regs_small) ;;
    *) flags=(MODEL_OPT="$unit_opt") ;;
  esac
  make -C "$dir/tree" --no-print-directory -j2 ONLY="$bench" "${flags[@]}" benches \
    >"$dir/build.log" 2>&1 || return 1
  make -s -C "$dir/tree" --no-print-directory ONLY="$bench" \
    --eval 'mutant-binary: ; @echo $(BIN_$(ONLY))' mutant-binary
}

# Prints passed, failed or timeout
run_test() {
  local dir=$1 binary=$2 entry=$3 bench test seed status
  IFS=: read -r bench test seed <<<"$entry"
  (cd "$dir/tree" && timeout "$limit" "$binary" +test="$test" +seed="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2) >"$dir/${test}_${seed}.log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    echo timeout
  elif [[ $status -eq 0 ]] && grep -q '^TEST PASSED' "$dir/${test}_${seed}.log"; then
    echo passed
  else
    echo failed
  fi
}

# BASELINE
# Every named test must pass on the unchanged RTL, or its kills would mean nothing.
baseline() {
  local bench=$1 dir=$out/base/$1 binary entry
  make_tree "$dir" "$bench"
  if ! binary=$(build_bench "$dir" "$bench"); then
    echo "no-build" >"$dir/status"
    return
  fi
  for entry in $(printf '%s\n' "${row_test[@]}" | grep "^$bench:" | sort -u); do
    echo "$entry $(run_test "$dir" "$binary" "$entry")" >>"$dir/status"
  done
}

# MUTANT
mutant() {
  local id=$1 dir=$out/$1 bench=${row_test[$1]%%:*} target current indent binary result
  make_tree "$dir" "$bench"
  target=$dir/tree/${row_file[$id]}
  current=$(sed -n "${row_line[$id]}p" "$target" 2>/dev/null)
  indent=${current%%[![:space:]]*}
  if [[ ${current#"$indent"} != "${row_old[$id]}" ]]; then
    echo stale >"$dir/status"
    return
  fi
  TEXT="$indent${row_new[$id]}" awk -v line="${row_line[$id]}" \
    'NR == line { print ENVIRON["TEXT"]; next } { print }' "$target" >"$dir/mutated.sv"
  diff "$target" "$dir/mutated.sv" >"$dir/change.diff"
  mv "$dir/mutated.sv" "$target"

  if ! binary=$(build_bench "$dir" "$bench"); then
    echo no-build >"$dir/status"
    return
  fi
  result=$(run_test "$dir" "$binary" "${row_test[$id]}")
  case $result in
    failed) echo killed ;;
    passed) echo survived ;;
    *) echo "$result" ;;
  esac >"$dir/status"
}

# RUN
throttle() {
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
}

mkdir -p "$out"
benches=$(for id in "${ids[@]}"; do echo "${row_test[$id]%%:*}"; done | sort -u)
for bench in $benches; do
  throttle
  baseline "$bench" &
done
for id in "${ids[@]}"; do
  throttle
  mutant "$id" &
done
wait

# REPORT
results=$out/results.txt
: >"$results"
bad=0
for id in "${ids[@]}"; do
  bench=${row_test[$id]%%:*}
  result=$(cat "$out/$id/status" 2>/dev/null || echo no-result)
  base=$(awk -v entry="${row_test[$id]}" '$1 == entry { print $2 }' "$out/base/$bench/status" 2>/dev/null)
  [[ $base == passed ]] || result="baseline-${base:-no-build}"
  note=""
  case $result in
    killed) ;;
    survived)
      if [[ ${row_status[$id]} == waived* ]]; then
        note="(${row_status[$id]})"
      else
        bad=$((bad + 1))
      fi
      ;;
    no-build) note="(no kill: the row leaves the table)"; bad=$((bad + 1)) ;;
    stale) note="(old text not found on line ${row_line[$id]})"; bad=$((bad + 1)) ;;
    *) bad=$((bad + 1)) ;;
  esac
  printf '%-4s %-9s %-32s %-9s %s\n' "$id" "${row_unit[$id]}" "${row_test[$id]}" "$result" "$note" |
    tee -a "$results"
done

killed=$(grep -c ' killed ' "$results")
echo "${#ids[@]} mutants, $killed killed, $bad not accepted"
[[ $bad -eq 0 ]]

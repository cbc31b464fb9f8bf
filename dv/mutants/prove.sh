#!/usr/bin/env bash
# Usage: dv/mutants/prove.sh ID   proves a row of the mutant table equivalent to the design
set -euo pipefail

id=$1
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[[ -n $row ]] || { echo "no row $id"; exit 1; }
IFS=$'\t' read -r _ _ file line _ _ old new _ _ <<<"$row"
module=$(basename "$file" .sv)
dir=build/mutants/proof_$id
equiv=dv/mutants/equiv
rm -rf "$dir"
mkdir -p "$dir"

[[ $(sed -n "${line}p" "$file" | sed 's/^ *//') == "$old" ]] ||
  { echo "$id: line $line does not hold the row's old text"; exit 1; }

# DESIGN AND MUTATED COPY
mkdir -p "$dir/rtl"
cp rtl/*.sv syn/fakeram_stubs.sv "$dir/rtl/"
awk -v n="$line" -v new="$new" 'NR == n { match($0, /^ */); $0 = substr($0, 1, RLENGTH) new } { print }' "$file" >"$dir/gate.sv"
cmp -s "$file" "$dir/gate.sv" && { echo "$id: the mutated copy equals the design"; exit 1; }
start=$SECONDS

# EQY
# eqy prints the last line only when every partition is proved, so a failed, unknown or crashed
# partition leaves it out.
if [[ -f $equiv/$id.eqy ]]; then
  cp "$equiv/$id.eqy" "$dir/"
  if [[ -f $equiv/${id}_env.sv ]]; then
    cp "$equiv/${id}_env.sv" "$dir/"
  fi
  cd "$dir"
  status=0
  eqy -f "$id.eqy" >proof.log 2>&1 || status=$?
  if [[ $status -eq 0 && -f $id/PASS ]] && grep -q 'Successfully proved designs equivalent' proof.log; then
    echo "$id: equivalent (eqy, $((SECONDS - start)) s)"
    exit 0
  fi
  grep -E 'Failed to prove|Could not prove|ERROR' proof.log | head -n 10 || tail -n 10 proof.log
  echo "$id: not proved (eqy exit $status, see $dir/proof.log)"
  exit 1
fi

# MITER
# Rows without an eqy configuration keep their SymbiYosys miter or Yosys equivalence script,
# which compare gold and gate copies under their own module names.
sed -i "s/^module $module\b/module ${module}_gate/" "$dir/gate.sv"
sed "s/^module $module\b/module ${module}_gold/" "$file" >"$dir/gold.sv"
rm "$dir/rtl/$module.sv"
if [[ -f $equiv/$id.ys ]]; then
  cp "$equiv/$id.ys" "$dir/"
  cd "$dir"
  yosys -q -l proof.log "$id.ys" >/dev/null 2>&1 || true
  passed='Equivalence successfully proven'
else
  cp "$equiv/${id}_miter.sv" "$equiv/$id.sby" "$dir/"
  cd "$dir"
  sby -f "$id.sby" >proof.log 2>&1 || true
  passed='DONE (PASS'
fi

if grep -qF "$passed" proof.log; then
  echo "$id: equivalent (miter, $((SECONDS - start)) s)"
else
  tail -n 3 proof.log
  echo "$id: not proved"
  exit 1
fi

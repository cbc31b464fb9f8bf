#!/usr/bin/env bash
# Usage: dv/mutants/prove.sh ID   proves a row of the mutant table equivalent to the design
set -euo pipefail

id=$1
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[[ -n $row ]] || { echo "no row $id"; exit 1; }
IFS=$'\t' read -r _ _ file line _ _ old new _ _ <<<"$row"
module=$(basename "$file" .sv)
dir=build/mutants/proof_$id
rm -rf "$dir"
mkdir -p "$dir"

[[ $(sed -n "${line}p" "$file" | sed 's/^ *//') == "$old" ]] ||
  { echo "$id: line $line does not hold the row's old text"; exit 1; }

# GOLD AND GATE COPIES
sed "s/^module $module\b/module ${module}_gold/" "$file" >"$dir/gold.sv"
awk -v n="$line" -v new="$new" 'NR == n { match($0, /^ */); $0 = substr($0, 1, RLENGTH) new } { print }' "$file" |
  sed "s/^module $module\b/module ${module}_gate/" >"$dir/gate.sv"

# The other design files, for a proof that needs the package or a submodule
mkdir -p "$dir/rtl"
cp rtl/*.sv syn/fakeram_stubs.sv "$dir/rtl/"
rm "$dir/rtl/$module.sv"

# A SymbiYosys miter, or a Yosys equivalence script where the fault changes no register and
# the submodules can stay shared black boxes
if [[ -f dv/mutants/equiv/$id.ys ]]; then
  cp "dv/mutants/equiv/$id.ys" "$dir/"
  cd "$dir"
  yosys -q -l proof.log "$id.ys" >/dev/null 2>&1 || true
  passed='Equivalence successfully proven'
else
  cp "dv/mutants/equiv/${id}_miter.sv" "dv/mutants/equiv/$id.sby" "$dir/"
  cd "$dir"
  sby -f "$id.sby" >proof.log 2>&1 || true
  passed='DONE (PASS'
fi

if grep -qF "$passed" proof.log; then
  echo "$id: equivalent (proof passed)"
else
  tail -n 3 proof.log
  echo "$id: not proved"
  exit 1
fi

#!/usr/bin/env bash
set -euo pipefail

kind=$1
report=$2

if [[ ! -s $report ]]; then
  echo "missing report $report" >&2
  exit 1
fi

field() {
  awk -v key="$1" '$1 == key { $1 = ""; sub(/^ /, ""); print; exit }' "$report"
}

number() {
  local value
  value=$(field "$1")
  if [[ ! $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    echo "no number for '$1' in $report" >&2
    exit 1
  fi
  echo "$value"
}

design=$(field design)
if [[ -z $design ]]; then
  echo "no design name in $report" >&2
  exit 1
fi

case $kind in
  synth)
    slack=$(number slack)
    cells=$(number cells)
    depth=$(number depth)
    near=$(number near)
    start=$(field startpoint)
    end=$(field endpoint)
    if [[ -z $start || -z $end ]]; then
      echo "no worst path in $report" >&2
      exit 1
    fi
    echo "$design: WC setup slack $slack ps, $cells cells, depth $depth, $start -> $end," \
      "$near endpoints under 250 ps"
    if awk -v a="$slack" 'BEGIN { exit !(a < 0) }'; then
      echo "$design: setup fails" >&2
      exit 1
    fi
    ;;
  pnr)
    setup_wc=$(number setup_WC)
    setup_bc=$(number setup_BC)
    hold_wc=$(number hold_WC)
    hold_bc=$(number hold_BC)
    unrouted=$(number unrouted)
    drc=$(number drc)
    cells=$(number cells)
    issues=$(number constraint_issues)
    echo "$design: setup $setup_wc/$setup_bc ps, hold $hold_wc/$hold_bc ps (WC/BC)," \
      "$unrouted unrouted nets, $drc DRC violations, $cells cells, $issues constraint issues"
    if awk -v a="$setup_wc" -v b="$setup_bc" -v c="$hold_wc" -v d="$hold_bc" \
      'BEGIN { exit !(a < 0 || b < 0 || c < 0 || d < 0) }' || ((unrouted > 0 || drc > 0 || issues > 0)); then
      echo "$design: layout fails" >&2
      exit 1
    fi
    ;;
  *)
    echo "unknown report kind $kind" >&2
    exit 1
    ;;
esac

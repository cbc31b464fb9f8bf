#!/usr/bin/env bash
set -euo pipefail

reports=$1
shift

fields=(setup_WC setup_BC hold_WC hold_BC unrouted drc cells area)
number='^-?[0-9]+(\.[0-9]+)?$'
failed=0

printf '%-28s %-16s %9s %9s %9s %9s %8s %5s %8s %10s %s\n' unit commit \
  "setup WC" "setup BC" "hold WC" "hold BC" unrouted drc cells "area um2" result

for entry in "$@"; do
  unit=${entry%%:*}
  instance=${entry#"$unit"}
  instance=${instance#:}
  variant=small${instance:+_$instance}
  report=$reports/$unit/$variant/agd_pnr_check.rpt

  if [[ ! -s $report ]]; then
    printf '%-28s no report %s\n' "$entry" "$report"
    failed=1
    continue
  fi

  # Each field is the first line that starts with its name.
  declare -A value=()
  for name in design commit "${fields[@]}"; do
    value[$name]=$(awk -v key="$name" '$1 == key { print $2; exit }' "$report")
  done

  bad=""
  [[ ${value[design]} == "$unit" ]] || bad="$bad design"
  [[ -n ${value[commit]} ]] || bad="$bad commit"
  for name in "${fields[@]}"; do
    [[ ${value[$name]} =~ $number ]] || bad="$bad $name"
  done
  if [[ -n $bad ]]; then
    printf '%-28s unparsable (%s) in %s\n' "$entry" "${bad# }" "$report"
    failed=1
    continue
  fi

  result=pass
  if awk -v a="${value[setup_WC]}" -v b="${value[setup_BC]}" -v c="${value[hold_WC]}" \
    -v d="${value[hold_BC]}" 'BEGIN { exit !(a < 0 || b < 0 || c < 0 || d < 0) }' ||
    ((value[unrouted] > 0 || value[drc] > 0)); then
    result=fail
    failed=1
  fi

  printf '%-28s %-16s %9s %9s %9s %9s %8s %5s %8s %10s %s\n' "$entry" "${value[commit]}" \
    "${value[setup_WC]}" "${value[setup_BC]}" "${value[hold_WC]}" "${value[hold_BC]}" \
    "${value[unrouted]}" "${value[drc]}" "${value[cells]}" "${value[area]}" "$result"
  unset value
done

exit $failed

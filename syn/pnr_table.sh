#!/usr/bin/env bash
set -euo pipefail

# --rst and --md print the rows of the list-table in the timing note and of the table in
# README.md instead of the plain table.
format=text
case ${1:-} in
  --rst) format=rst; shift ;;
  --md) format=md; shift ;;
esac

reports=$1
shift

fields=(setup_WC setup_BC hold_WC hold_BC unrouted drc constraint_issues cells area)
number='^-?[0-9]+(\.[0-9]+)?$'
failed=0

# Thousands separators for the documents
grouped() {
  local whole=${1%%.*} fraction=""
  [[ $1 == *.* ]] && fraction=.${1#*.}
  while [[ $whole =~ ^(-?[0-9]+)([0-9]{3})($|,) ]]; do
    whole=${BASH_REMATCH[1]},${BASH_REMATCH[2]}${whole:${#BASH_REMATCH[1]}+3}
  done
  echo "$whole$fraction"
}

# Negative slack is set in bold in README.md
slack_md() {
  if [[ $1 == -* ]]; then echo "**$1**"; else echo "$1"; fi
}

# UNIT ROWS
if [[ $format == text ]]; then
  printf '%-28s %-16s %9s %9s %9s %9s %8s %5s %8s %10s %s\n' unit commit \
    "setup WC" "setup BC" "hold WC" "hold BC" unrouted drc cells "area um2" result
fi

for entry in "$@"; do
  unit=${entry%%:*}
  instance=${entry#"$unit"}
  instance=${instance#:}
  variant=small${instance:+_$instance}
  report=$reports/$unit/$variant/agd_pnr_check.rpt

  if [[ ! -s $report ]]; then
    printf '%-28s no report %s\n' "$entry" "$report" >&2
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
    printf '%-28s unparsable (%s) in %s\n' "$entry" "${bad# }" "$report" >&2
    failed=1
    continue
  fi

  result=pass
  if awk -v a="${value[setup_WC]}" -v b="${value[setup_BC]}" -v c="${value[hold_WC]}" \
    -v d="${value[hold_BC]}" 'BEGIN { exit !(a < 0 || b < 0 || c < 0 || d < 0) }' ||
    ((value[unrouted] > 0 || value[drc] > 0 || value[constraint_issues] > 0)); then
    result=fail
    failed=1
  fi

  case $format in
    text)
      printf '%-28s %-16s %9s %9s %9s %9s %8s %5s %8s %10s %s\n' "$entry" "${value[commit]}" \
        "${value[setup_WC]}" "${value[setup_BC]}" "${value[hold_WC]}" "${value[hold_BC]}" \
        "${value[unrouted]}" "${value[drc]}" "${value[cells]}" "${value[area]}" "$result"
      ;;
    rst)
      printf '   * - ``%s``%s\n' "$unit" "${instance:+ ($instance)}"
      printf '     - %s\n' "${value[setup_WC]} / ${value[setup_BC]}" \
        "${value[hold_WC]} / ${value[hold_BC]}" "${value[unrouted]}" "${value[drc]}" \
        "$(grouped "${value[cells]}")" "$(grouped "${value[area]}")" "\`\`${value[commit]}\`\`"
      ;;
    md)
      printf '| `%s`%s | %s / %s | %s / %s | %s | %s | %s | %s | `%s` |\n' "$unit" \
        "${instance:+ $instance}" "$(slack_md "${value[setup_WC]}")" \
        "$(slack_md "${value[setup_BC]}")" "$(slack_md "${value[hold_WC]}")" \
        "$(slack_md "${value[hold_BC]}")" "${value[unrouted]}" "${value[drc]}" \
        "$(grouped "${value[cells]}")" "$(grouped "${value[area]}")" "${value[commit]}"
      ;;
  esac
  unset value
done

exit $failed

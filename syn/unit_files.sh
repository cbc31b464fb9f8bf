#!/usr/bin/env bash
set -euo pipefail

top=$1
rtl=rtl

if [[ ! -f $rtl/$top.sv ]]; then
  echo "no file $rtl/$top.sv" >&2
  exit 1
fi

# MODULE CLOSURE
declare -A needed=([$top]=1)
queue=("$top")
while ((${#queue[@]})); do
  module=${queue[0]}
  queue=("${queue[@]:1}")
  for name in $(sed -e 's://.*$::' "$rtl/$module.sv" | grep -ow 'agd_[a-z0-9_]*' | sort -u); do
    if [[ -f $rtl/$name.sv && $name != agd_pkg && -z ${needed[$name]:-} ]]; then
      needed[$name]=1
      queue+=("$name")
    fi
  done
done

echo "$rtl/agd_pkg.sv"
printf '%s\n' "${!needed[@]}" | sort | sed "s:^:$rtl/:; s:\$:.sv:"

#!/usr/bin/env bash
# Elaboration check of the synthesizable design
# usage: tools/elab.sh TOP "FILE_LISTS" "PARAMETERS" "MACRO_LISTS" LOG
set -euo pipefail
top=$1
lists=$2
params=$3
macro_lists=$4
log=$5
mkdir -p "$(dirname "$log")"

args=(lint --top "$top" --rules chip --no-latches)
for list in $lists; do
  case $list in
    *.f) args+=(-f "$list") ;;
    *) args+=("$list") ;;
  esac
done
for param in $params; do
  args+=(-G "$param")
done

# Keep macro models as trusted black boxes
for list in $macro_lists; do
  for file in $(grep -v '^\s*\(#\|//\|$\)' "$list"); do
    args+=(--ours "$file")
    for module in $(sed -n 's/^\s*module\s\+\(RM_IHPSG13_[A-Za-z0-9_]\+\).*/\1/p' "$file"); do
      args+=(--blackbox "$module")
    done
  done
done

echo "elab: $top ${params:-default}"
if gatesyn "${args[@]}" >"$log" 2>&1; then
  echo "elab: $top ${params:-default} clean"
else
  grep -E 'ERROR|error' "$log" | head -40
  echo "elab: $top ${params:-default} refused, see $log"
  exit 1
fi

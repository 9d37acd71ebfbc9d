#!/usr/bin/env bash
# Run every mutant of the table against its test in Verilator
# usage: dv/mutants/run.sh TABLE
set -uo pipefail
table=$1
root=$(pwd)

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7 waiver=$8
  local dir=build/mutants/$id verdict
  rm -rf "$dir"
  mkdir -p "$dir"

  # Mutate a copy of the sources and link the rest of the tree
  cp -r rtl "$dir/rtl"
  for entry in "$root"/*; do
    case ${entry##*/} in
      rtl | build) ;;
      *) ln -s "$entry" "$dir/" ;;
    esac
  done
  if ! python3 dv/mutants/mutate.py apply "$dir/$file" "$line" "$old" "$new" >"$dir/apply.log"; then
    verdict="line gone"
  else
    make -C "$dir" --no-print-directory test T="$test" SIMULATORS=verilator >"$dir/test.log" 2>&1
    if grep -qs '^FAIL no build' "$dir"/build/test/*/verilator/*/result; then
      verdict="no build"
    elif grep -qs '^XFAIL\|^XPASS' "$dir"/build/test/*/verilator/*/result; then
      verdict="test is a known failure"
    elif grep -qs '^FAIL time-out' "$dir"/build/test/*/verilator/*/result; then
      verdict="time-out, not a kill"
    elif grep -qs '^FAIL' "$dir"/build/test/*/verilator/*/result; then
      verdict="killed"
    elif [ -n "$waiver" ]; then
      verdict="survived, waived: $waiver"
    else
      verdict="survived"
    fi
  fi
  echo "$verdict" >"$dir/verdict"
  echo "mutant $id $unit $file:$line by $test: $verdict"
}
export -f run_one
export root

rows=$(python3 dv/mutants/mutate.py tsv "$table")
if [ -z "$rows" ]; then
  echo "mutants: none drawn yet"
  exit 0
fi
echo "mutants: $(wc -l <<<"$rows") in the table"
jobs=$(($(nproc) / 2 > 0 ? $(nproc) / 2 : 1))
tr '\t' '\037' <<<"$rows" |
  xargs -d '\n' -P "$jobs" -I{} bash -c 'IFS=$'"'"'\037'"'"' read -r -a f <<<"$1"; run_one "${f[@]}"' _ {}

# Count the verdicts, and fail on any but a kill or a waived survivor
verdicts=$(python3 dv/mutants/mutate.py tsv "$table" | cut -f1 | while read -r id; do
  cat "build/mutants/$id/verdict" 2>/dev/null || echo "no verdict"
done)
sed 's/^survived, waived.*/waived/' <<<"$verdicts" | sort | uniq -c
! grep -qv '^killed$\|^survived, waived' <<<"$verdicts"

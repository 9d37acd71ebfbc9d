#!/usr/bin/env bash
# Run the mutants of the table against their tests in the simulator
# usage: dv/mutants/run.sh TABLE [ID...]
# MUTANT_JOBS sets how many mutants run at once, or else make's -j, or else every core. Each
# mutant runs its row's test on that test's first seed. A decided equivalence proof is kept in
# the proof file beside the table with the checksum of the unmutated file, and is not run again
# while that checksum holds.
set -uo pipefail
table=$1
shift
root=$(pwd)
work=$root/build/mutants
proofs=$root/$(dirname "$table")/proofs.txt
start=$(date +%s)

jobs=${MUTANT_JOBS:-}
if [ -z "$jobs" ] && [[ " ${MAKEFLAGS:-} " =~ \ -j([0-9]+)\  ]]; then
  jobs=${BASH_REMATCH[1]}
fi
jobs=${jobs:-$(nproc)}

# Keep the outer make's job server away from the runs
unset MAKEFLAGS MFLAGS MAKELEVEL

# Copy the sources and benches of a tree into a folder and link the rest. The base copy takes
# both from the work tree, so that edits made during the run reach no mutant.
make_copy() {
  local dir=$1 from=$2 entry
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$from/rtl" "$dir/rtl"
  for entry in "$root"/*; do
    case ${entry##*/} in
      rtl | build) ;;
      dv) if [ "$from" = "$root" ]; then cp -r "$entry" "$dir/dv"; else ln -s "$from/dv" "$dir/dv"; fi ;;
      *) ln -s "$entry" "$dir/" ;;
    esac
  done
}

# Print a test's top, seeds and file lists, one to a line
test_info() {
  make -s --no-print-directory -C "$1" --eval \
    "mutant-info: ; @echo '\$($2_TOP)'; echo '\$($2_SEEDS)'; echo '\$($2_FILES)'" mutant-info
}

# Elaborate the test's sources, so that a mutant that does not compile is told from a kill. Names
# used ahead of their declaration pass, as they do in the simulator.
build_check() {
  local dir=$1 test=$2 top files args=() item
  {
    read -r top
    read -r _
    read -r files
  } < <(test_info "$dir" "$test")
  [ -n "$top" ] || return 1
  for item in $files; do
    if [[ $item == *.f ]]; then args+=(-f "$item"); else args+=("$item"); fi
  done
  (cd "$dir" && slang -q --allow-use-before-declare --timescale 1ns/1ps --top "$top" "${args[@]}")
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7 waiver=$8
  local dir=$work/$id verdict="" result seed module prove sum
  make_copy "$dir" "$work/base"

  # Plant the fault in the copy, then check that it builds
  if ! python3 dv/mutants/mutate.py apply "$dir/$file" "$line" "$old" "$new" >"$dir/apply.log" 2>&1; then
    verdict="line gone"
  elif [ "$(cat "$work/base/$test.verdict" 2>/dev/null)" != "PASS" ]; then
    verdict="test does not pass unmutated, not a kill"
  elif ! build_check "$dir" "$test" >"$dir/build.log" 2>&1; then
    verdict="no build"
  else
    # Run the test's first seed
    seed=$(test_info "$dir" "$test" | sed -n 2p | awk '{ print $1 }')
    make -C "$dir" --no-print-directory test T="$test" SIMULATORS=sim NPROC=1 \
      "${test}_SEEDS=$seed" >>"$dir/test.log" 2>&1
    result=$(cat "$dir/build/test/$test/sim/$seed/result" 2>/dev/null)
    case $result in
      "FAIL time-out"*) verdict="time-out on seed $seed, not a kill" ;;
      FAIL*) verdict="killed (seed $seed)" ;;
      XFAIL* | XPASS*) verdict="test is a known failure, not a kill" ;;
      PASS*) ;;
      *) verdict="no result for seed $seed" ;;
    esac
    if [ -z "$verdict" ]; then
      # Prove the mutated file's first module, or the enclosing module that the waiver names
      module=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$dir/$file" | head -1)
      if [[ $waiver =~ proved\ on\ (mzp_[a-z0-9_]+) ]]; then module=${BASH_REMATCH[1]}; fi
      sum=$(sha256sum "$work/base/$file" | cut -d' ' -f1)
      if [[ $waiver == equivalent* ]] &&
        grep -qxF "$id $sum proved equivalent" "$work/base/proofs.txt" 2>/dev/null; then
        verdict="survived, proved equivalent"
        echo "proof kept from $proofs, $file unchanged" >"$dir/equiv.log"
      elif [[ $waiver == equivalent* ]]; then
        # Prove a survivor that the table calls equivalent equal to the unmutated module
        if [[ $waiver == *miter* ]]; then
          prove=(dv/mutants/miter.sh "$unit" "$module" "$work/base" "$dir" "$dir/equiv")
        else
          prove=(tools/equiv.sh "$module" "$work/base" "$dir"
            "rtl/mzp_pkg.f rtl/mzp_lib.f rtl/mzp_$unit.f" rtl/mzp_sim_macros.f "$dir/equiv")
        fi
        if "${prove[@]}" >"$dir/equiv.log" 2>&1; then
          verdict="survived, proved equivalent"
          echo "$id $sum proved equivalent" >"$dir/proof"
        else
          verdict="survived, not proved equivalent, see $dir/equiv.log"
        fi
      elif [ -n "$waiver" ]; then
        verdict="survived, waived"
      else
        verdict="survived"
      fi
    fi
  fi
  echo "$verdict" >"$dir/verdict"
  echo "mutant $id $unit $file:$line by $test: $verdict$(grep -h 'moved' "$dir/apply.log" | sed 's/^/, /')"
}
export -f make_copy test_info build_check run_one
export root work proofs

rows=$(python3 dv/mutants/mutate.py tsv "$table" "$@")
if [ -z "$rows" ]; then
  echo "mutants: none to run"
  exit 0
fi
echo "mutants: $(wc -l <<<"$rows") to run, $jobs at a time"

# Run each test's first seed once on the unmutated sources
tests=$(cut -f7 <<<"$rows" | sort -u | tr '\n' ' ')
make_copy "$work/base" "$root"
[ -f "$proofs" ] && cp "$proofs" "$work/base/proofs.txt"
registered=" $(make -s --no-print-directory -C "$work/base" --eval 'mutant-tests: ; @echo $(TESTS)' \
  mutant-tests) "
first_seeds=()
for test in $tests; do
  first_seeds+=("${test}_SEEDS=$(test_info "$work/base" "$test" | sed -n 2p | awk '{ print $1 }')")
done
make -C "$work/base" --no-print-directory test SIMULATORS=sim NPROC="$jobs" "${first_seeds[@]}" \
  T="$(for test in $tests; do [[ $registered == *" $test "* ]] && echo "$test"; done | xargs)" \
  >"$work/base/test.log" 2>&1
for test in $tests; do
  verdict=PASS
  seed=$(test_info "$work/base" "$test" | sed -n 2p | awk '{ print $1 }')
  grep -qs '^PASS' "$work/base/build/test/$test/sim/${seed:-none}/result" || verdict=FAIL
  build_check "$work/base" "$test" >"$work/base/$test.build.log" 2>&1 || verdict=FAIL
  echo "$verdict" >"$work/base/$test.verdict"
  if [ "$verdict" != PASS ]; then
    echo "mutants: $test does not pass or build unmutated, see $work/base/test.log"
  fi
done

# Start the mutants whose tests cost most first, by the simulator times in dv/costs.txt
ordered=$(awk -F'\t' 'NR == FNR { split($0, f, " "); sub("/sim$", "", f[1]); cost[f[1]] = f[2]; next }
  { print (($7 in cost) ? cost[$7] : 0) "\t" $0 }' <(grep '/sim ' dv/costs.txt) - <<<"$rows" |
  sort -t$'\t' -k1,1nr -s | cut -f2-)

tr '\t' '\037' <<<"$ordered" |
  xargs -d '\n' -P "$jobs" -I{} bash -c 'IFS=$'"'"'\037'"'"' read -r -a f <<<"$1"; run_one "${f[@]}"' _ {}

# Keep the proofs decided in this run beside the table, replacing each row's older entry
for id in $(cut -f1 <<<"$rows"); do
  [ -f "$work/$id/proof" ] || continue
  { grep -v "^$id " "$proofs" 2>/dev/null; cat "$work/$id/proof"; } | sort >"$proofs.new"
  mv "$proofs.new" "$proofs"
  echo "mutants: $(cat "$work/$id/proof") kept in $proofs"
done

# Count the verdicts, and fail on any but a kill, a proof or a waived survivor
verdicts=$(cut -f1 <<<"$rows" | while read -r id; do
  echo "$id $(cat "$work/$id/verdict" 2>/dev/null || echo "no verdict")"
done)
failed=$(grep -v '^M[0-9]* \(killed\|survived, waived$\|survived, proved equivalent$\)' <<<"$verdicts")
killed=$(grep -c '^M[0-9]* killed' <<<"$verdicts")
proved=$(grep -c '^M[0-9]* survived, proved equivalent$' <<<"$verdicts")
waived=$(grep -c '^M[0-9]* survived, waived$' <<<"$verdicts")
[ -n "$failed" ] && sed 's/^/failed: /' <<<"$failed"
status=0
[ -n "$failed" ] && status=1

# Allow at most two waivers in the whole table, besides the survivors proved equivalent
waivers=$(python3 dv/mutants/mutate.py tsv "$table" |
  awk -F'\t' '$8 != "" && $8 !~ /^equivalent/' | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers waivers in the table, at most 2 are allowed"
  status=1
fi
echo "mutants: $killed killed, $proved proved equivalent, $waived waived," \
  "$(grep -c . <<<"$failed") failed in $(($(date +%s) - start)) s"
exit $status

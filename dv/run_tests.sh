#!/usr/bin/env bash
# Test runner
#   dv/run_tests.sh run NAME SIMULATOR SEED DIR LIMIT COMMAND...
#   dv/run_tests.sh summary RESULT...
set -u
known=${KNOWN_FAILURES:-dv/known_failures.txt}

is_known() {
  [ -f "$known" ] && grep -qE "^\s*$1\s*(#|$)" "$known"
}

run_one() {
  local name=$1 simulator=$2 seed=$3 dir=$4 limit=$5
  shift 5
  local root status reason verdict start
  root=$(pwd)
  mkdir -p "$dir"
  rm -f "$dir/result"

  # Link the tree so that file lists and test inputs resolve from the run folder
  for entry in "$root"/*; do
    [ "$entry" != "$root/build" ] && ln -sfn "$entry" "$dir/"
  done

  start=$(date +%s)
  if [[ $1 == */* && ! -x $1 ]]; then
    status=127
    reason="no build"
    echo "$1 was not built" >"$dir/log"
  else
    (cd "$dir" && exec timeout -k 10 "$limit" "$@") >"$dir/log" 2>&1
    status=$?
    reason=""
  fi

  # Judge by exit status, PASS line and absence of a FAIL line
  if [ -z "$reason" ]; then
    if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
      reason="time-out after $limit s"
    elif [ "$status" -ne 0 ]; then
      reason="exit status $status"
    elif grep -qE '^FAIL( |:|$)' "$dir/log"; then
      reason=$(grep -m1 -E '^FAIL( |:|$)' "$dir/log")
    elif ! grep -qE '^PASS( |$)' "$dir/log"; then
      reason="no PASS line"
    fi
  fi
  if is_known "$name"; then
    verdict=$([ -z "$reason" ] && echo XPASS || echo XFAIL)
  else
    verdict=$([ -z "$reason" ] && echo PASS || echo FAIL)
  fi
  echo "$verdict $reason" >"$dir/result"
  printf '%-5s %s seed %s %s (%d s)%s\n' "$verdict" "$name" "$seed" "$simulator" \
    $(($(date +%s) - start)) "${reason:+: $reason, see $dir/log}"
}

summary() {
  local passed=0 failed=0 xfail=0 xpass=0 result verdict
  local failures=()
  for result in "$@"; do
    verdict=$(cut -d' ' -f1 "$result" 2>/dev/null)
    case $verdict in
      PASS) passed=$((passed + 1)) ;;
      XFAIL) xfail=$((xfail + 1)) ;;
      XPASS) xpass=$((xpass + 1)) ;;
      *)
        failed=$((failed + 1))
        failures+=("${result%/result}")
        ;;
    esac
  done
  for result in "${failures[@]}"; do
    echo "failed: $result"
  done
  if [ $((xfail + xpass)) -gt 0 ]; then
    echo "known failures: $xfail XFAIL, $xpass XPASS"
  fi
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
}

mode=$1
shift
case $mode in
  run) run_one "$@" ;;
  summary) summary "$@" ;;
  *)
    echo "usage: $0 run|summary ..."
    exit 2
    ;;
esac

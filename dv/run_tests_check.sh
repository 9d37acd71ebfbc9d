#!/usr/bin/env bash
# Test runner check
set -u
work=build/run_tests_check
rm -rf "$work"
mkdir -p "$work"

# Known failures of fake tests
export KNOWN_FAILURES=$work/known_failures.txt
cat >"$KNOWN_FAILURES" <<'EOF'
# Fake known failures
check_listed  sim  ^check_listed: rate [0-9.]+ below 10 \(1 errors\)$  # rate check in the simulator
check_both  *  ^check_both: rate [0-9.]+ below 10$  # rate check in both simulators
check_bad  sim  # entry without a pattern
EOF
export SIM_ERROR_LINES='^SIMULATOR ERROR'
listed='echo "FAIL check_listed: rate 6.48 below 10 (1 errors)"'
other='echo "FAIL check_listed: packet 12 out of order in flow 3 (1 errors)"'

wrong=0
number=0

# Run one fake test and compare its verdict with the expected one
expect() {
  local want=$1 what=$2 name=$3 simulator=$4 limit=$5 dir got
  shift 5
  number=$((number + 1))
  dir=$work/$number
  dv/run_tests.sh run "$name" "$simulator" 1 "$dir" "$limit" "$@" >/dev/null
  got=$(cut -d' ' -f1 "$dir/result" 2>/dev/null)
  if [ "$got" = "$want" ]; then
    echo "run_tests check: $want as expected, $what"
  else
    echo "run_tests check: ${got:-no verdict} instead of $want, $what, see $dir/result"
    wrong=$((wrong + 1))
  fi
}

# Listed tests
expect XFAIL "the listed check failing in its simulator" check_listed sim 10 \
  bash -c "$listed; exit 1"
expect FAIL "another FAIL line of a listed test" check_listed sim 10 \
  bash -c "$other; exit 1"
expect FAIL "the listed FAIL line and another" check_listed sim 10 \
  bash -c "$listed; echo 'FAIL: flows [0] miss their reservation'; exit 1"
expect FAIL "the listed FAIL line with a second failure counted" check_listed sim 10 \
  bash -c "echo 'FAIL check_listed: rate 6.48 below 10 (2 errors)'; exit 1"
expect FAIL "the listed FAIL line in the other simulator" check_listed verilator 10 \
  bash -c "$listed; exit 1"
expect XFAIL "an entry for both simulators, in Verilator" check_both verilator 10 \
  bash -c "echo 'FAIL check_both: rate 7.40 below 10'; exit 1"
expect FAIL "the listed FAIL line with exit status 2" check_listed sim 10 \
  bash -c "$listed; exit 2"
expect FAIL "the listed FAIL line after a simulator error line" check_listed sim 10 \
  bash -c "echo 'SIMULATOR ERROR: assertion failed'; $listed; exit 1"
expect FAIL "exit status 1 without a FAIL line" check_listed sim 10 \
  bash -c "echo 'PASS check_listed'; exit 1"
expect FAIL "exit status 0 without a PASS line" check_listed sim 10 \
  bash -c "echo 'ran to the end'"
expect FAIL "a time-out" check_listed sim 1 \
  bash -c "$listed; sleep 5"
expect FAIL "a test that was not built" check_listed sim 10 \
  "$work/not_built"
expect FAIL "a command that cannot start" check_listed sim 10 \
  no-such-command-anywhere
expect XPASS "a listed test that passes" check_listed sim 10 \
  bash -c "echo 'PASS check_listed'"
expect FAIL "an entry without a pattern" check_bad sim 10 \
  bash -c "echo 'FAIL check_bad: rate 6.48 below 10'; exit 1"
SIM_ERROR_LINES='' expect FAIL "the simulator's error lines unknown" check_listed sim 10 \
  bash -c "$listed; exit 1"

# Tests that are not listed
expect FAIL "a failing test that is not listed" check_other sim 10 \
  bash -c "echo 'FAIL check_other: rate 6.48 below 10 (1 errors)'; exit 1"
expect PASS "a passing test that is not listed" check_other sim 10 \
  bash -c "echo 'PASS check_other'"

if [ "$wrong" -ne 0 ]; then
  echo "run_tests check: FAIL, $wrong of $number verdicts wrong"
  exit 1
fi
echo "run_tests check: PASS, $number verdicts right"

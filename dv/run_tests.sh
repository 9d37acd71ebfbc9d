#!/usr/bin/env bash
# Test runner
#   dv/run_tests.sh run NAME SIMULATOR SEED DIR LIMIT COMMAND...
#   dv/run_tests.sh summary RESULT...
#   dv/run_tests.sh build TOP DIR LIMIT COMMAND...
#   dv/run_tests.sh costs COUNT RESULT_OR_BINARY...
#   dv/run_tests.sh order TABLE TOPS TARGET...
#   dv/run_tests.sh table TABLE RESULT_OR_BINARY...
set -u
known=${KNOWN_FAILURES:-dv/known_failures.txt}

# Patterns of the known failures of a test in a simulator, one a line. A malformed entry of
# the test fails the lookup, so that it waives nothing.
known_patterns() {
  [ -f "$known" ] || return 0
  awk -v name="$1" -v simulator="$2" '
    $1 != name { next }
    {
      pattern = $0
      sub(/^[ \t]*[^ \t]+[ \t]+[^ \t]+[ \t]+/, "", pattern)
      if (($2 != "sim" && $2 != "verilator" && $2 != "*") || !match(pattern, /[ \t]#/) ||
        RSTART == 1) {
        bad = FILENAME " line " NR " is not TEST SIMULATOR PATTERN # REASON"
        next
      }
      pattern = substr(pattern, 1, RSTART - 1)
      sub(/[ \t]+$/, "", pattern)
      if ($2 == simulator || $2 == "*") patterns = patterns pattern "\n"
    }
    END {
      printf "%s", bad ? bad : patterns
      exit bad != ""
    }' "$known"
}

# The FAIL lines on standard input whose message no pattern matches
unlisted_failures() {
  local patterns=$1 line
  while IFS= read -r line; do
    sed -E 's/^FAIL:? ?//' <<<"$line" | grep -qE -f <(printf '%s\n' "$patterns") || echo "$line"
  done
}

run_one() {
  local name=$1 simulator=$2 seed=$3 dir=$4 limit=$5
  shift 5
  local root status reason verdict start wall cpu failing patterns unlisted
  root=$(pwd)
  mkdir -p "$dir"
  rm -f "$dir/result" "$dir/time"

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
    timed "$dir/time" bash -c 'cd "$1" && shift && exec timeout -k 10 "$@"' _ "$dir" "$limit" "$@" \
      >"$dir/log" 2>&1
    status=$?
    reason=""
  fi

  # Judge by exit status, PASS line and FAIL lines
  failing=$(grep -E '^FAIL( |:|$)' "$dir/log")
  if [ -z "$reason" ]; then
    if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
      reason="time-out after $limit s"
    elif [ "$status" -eq 126 ] || [ "$status" -eq 127 ]; then
      reason="could not run (exit status $status)"
    elif [ -n "$failing" ]; then
      reason=${failing%%$'\n'*}
    elif [ "$status" -ne 0 ]; then
      reason="exit status $status"
    elif ! grep -qE '^PASS( |$)' "$dir/log"; then
      reason="no PASS line"
    fi
  fi
  verdict=$([ -z "$reason" ] && echo PASS || echo FAIL)

  # Waive a failure only where every FAIL line matches a known failure of the test in this
  # simulator. Exit status 1 is expected, because both simulators give it for the $fatal that
  # ends a failed test. They also give it for $error. Verilator stops there before the bench
  # prints its FAIL line, but the simulator carries on, so its error lines fail the run. A
  # time-out or a run that could not start fails in any case.
  case $status in
    124 | 126 | 127 | 137) ;;
    *)
      if ! patterns=$(known_patterns "$name" "$simulator"); then
        verdict=FAIL
        reason=$patterns
      elif [ -n "$patterns" ] && [ "$verdict" = PASS ]; then
        verdict=XPASS
      elif [ -n "$patterns" ] && [ -n "$failing" ]; then
        unlisted=$(unlisted_failures "$patterns" <<<"$failing")
        if [ -n "$unlisted" ]; then
          reason="${unlisted%%$'\n'*} (not a known failure)"
        elif [ "$status" -ne 1 ]; then
          reason="exit status $status after $reason"
        elif [ "$simulator" = sim ] && [ -z "${SIM_ERROR_LINES:-}" ]; then
          reason="SIM_ERROR_LINES is not set, so the simulator's error lines cannot be checked"
        elif [ "$simulator" = sim ] && grep -qE -- "$SIM_ERROR_LINES" "$dir/log"; then
          reason="$(grep -m1 -E -- "$SIM_ERROR_LINES" "$dir/log") (not a known failure)"
        else
          verdict=XFAIL
        fi
      fi
      ;;
  esac
  echo "$verdict $reason" >"$dir/result"
  read -r wall cpu 2>/dev/null <"$dir/time" || { wall=$(($(date +%s) - start)); cpu=0; }
  printf '%-5s %s seed %s %s (%s s, %s s CPU)%s\n' "$verdict" "$name" "$seed" "$simulator" \
    "$wall" "$cpu" "${reason:+: $reason, see $dir/log}"
}

# Run a command and write its wall and CPU seconds, its own and its children's, to a file
timed() {
  local file=$1 status
  shift
  local TIMEFORMAT='%R %U %S'
  { time "$@" 2>&3 3>&-; } 3>&2 2>"$file.raw"
  status=$?
  awk '{ printf "%.0f %.0f\n", $1, $2 + $3 }' "$file.raw" >"$file"
  rm -f "$file.raw"
  return $status
}

# Take up to COUNT free job slots from the pool's job server for a job that can run several
# processes, so that the pool never runs more processes than it has cores. A job takes only the
# slots that are free at its start and never waits for more, because jobs that each held part of
# what they wait for would wait on each other.
tokens=""
take_slots() {
  local count=$1 fifo
  [[ $count -gt 0 && ${MAKEFLAGS:-} =~ --jobserver-auth=fifo:([^ ]+) ]] || return 0
  fifo=${BASH_REMATCH[1]}
  exec {slot_fd}<>"$fifo"
  # Read without blocking in one call, because a timed-out shell read can drop a slot it took
  tokens=$(python3 -c '
import os, sys
fd = os.open(sys.argv[1], os.O_RDWR | os.O_NONBLOCK)
try:
    sys.stdout.write(os.read(fd, int(sys.argv[2])).decode())
except BlockingIOError:
    pass
' "$fifo" "$count")
}

give_slots() {
  [ -n "$tokens" ] && printf '%s' "$tokens" >&"$slot_fd"
  tokens=""
}

# Build a Verilator top unless its binary is newer than every source it read and every file list
build_one() {
  local top=$1 dir=$2 limit=$3
  shift 3
  local binary=$dir/V$top command="$*" wall cpu jobs args index
  mkdir -p "$dir"
  if [ -x "$binary" ] && [ "$(cat "$dir/command" 2>/dev/null)" = "$command" ] &&
    is_fresh "$binary" "$dir/V${top}__ver.d"; then
    echo "build: $top in Verilator is up to date"
    return 0
  fi
  rm -f "$binary" "$dir/command" "$dir/time"
  # Compile in as many processes as the pool has free slots, up to the number the top asks for
  jobs=$(sed -n 's/.*--build-jobs \([0-9]\+\).*/\1/p' <<<"$command")
  take_slots $((${jobs:-1} - 1))
  trap give_slots EXIT
  args=("$@")
  if [[ ${MAKEFLAGS:-} == *--jobserver-auth=* ]]; then
    jobs=$((1 + ${#tokens}))
    for index in "${!args[@]}"; do
      [ "${args[index]}" = --build-jobs ] && args[index + 1]=$jobs
    done
  fi
  echo "build: $top in Verilator, ${jobs:-1} compile jobs"
  if (unset MAKEFLAGS MFLAGS MAKELEVEL && timed "$dir/time" timeout "$limit" "${args[@]}") \
    >"$dir/build.log" 2>&1 && [ -x "$binary" ]; then
    echo "$command" >"$dir/command"
    read -r wall cpu <"$dir/time"
    echo "build: $top in Verilator ($wall s, $cpu s CPU)"
  else
    echo "BUILD $top failed in Verilator, see $dir/build.log"
    return 1
  fi
}

is_fresh() {
  local binary=$1 deps=$2 file
  [ -f "$deps" ] || return 1
  for file in $(sed 's/^.*: //' "$deps") $(find rtl dv -name '*.f'); do
    [ -e "$file" ] && ! [ "$file" -nt "$binary" ] || return 1
  done
}

# Order make targets longest chain first, by a table of seconds. A Verilator build counts its own
# seconds and those of its longest run among the targets, because its runs wait for it. A target
# missing from the table counts as a minute. TOPS pairs each test with its top (NAME:TOP).
order() {
  local table=$1 tops=$2
  shift 2
  printf '%s\n' "$@" | awk -v table="$table" -v tops="$tops" '
    BEGIN {
      while ((getline line < table) > 0) {
        if (line ~ /^#/ || split(line, field, " ") < 2) continue
        cost[field[1]] = field[2]
      }
      count = split(tops, pair, " ")
      for (i = 1; i <= count; i++) {
        split(pair[i], part, ":")
        top[part[1]] = part[2]
      }
    }
    {
      target[NR] = $0
      key = $0
      parts = split($0, part, "/")
      if (parts == 6 && part[6] == "result") {
        key = part[3] "/" part[4]
      } else if ($0 ~ /^build\/test\/verilator\//) {
        key = "build/" part[4]
        built[NR] = part[4]
      }
      own[NR] = (key in cost) ? cost[key] : 60
      if (parts == 6 && part[4] == "verilator" && (part[3] in top) && own[NR] > tail[top[part[3]]])
        tail[top[part[3]]] = own[NR]
    }
    END {
      for (i = 1; i <= NR; i++) {
        seconds = own[i] + ((i in built) ? tail[built[i]] : 0)
        printf "%d %d %s\n", seconds, i, target[i]
      }
    }' | sort -k1,1nr -k2,2n | cut -d' ' -f3
}

# Rewrite the cost table with the wall seconds of the given runs and builds, the longest seed of
# each test and simulator, and keep the entries of everything else
table() {
  local file=$1 item dir wall cpu key
  shift
  for item in "$@"; do
    dir=$(dirname "$item")
    [ -f "$dir/time" ] || continue
    read -r wall cpu <"$dir/time"
    case $item in
      build/test/verilator/*) key=build/$(basename "$dir") ;;
      *) key=$(cut -d/ -f3-4 <<<"$dir") ;;
    esac
    echo "$key $wall"
  done | awk -v file="$file" '
    { if (!($1 in fresh) || $2 > fresh[$1]) fresh[$1] = $2 }
    END {
      while ((getline line < file) > 0) {
        if (line ~ /^#/) { print line; continue }
        split(line, field, " ")
        if (!(field[1] in fresh)) kept[field[1]] = field[2]
      }
      for (key in fresh) kept[key] = fresh[key]
      for (key in kept) print key, kept[key] | "sort"
    }' >"$file.new"
  mv "$file.new" "$file"
}

# The costliest runs and builds, by CPU seconds, with the sums of wall and CPU time
costs() {
  local count=$1 item dir wall cpu
  shift
  for item in "$@"; do
    dir=$(dirname "$item")
    [ -f "$dir/time" ] || continue
    read -r wall cpu <"$dir/time"
    echo "$cpu $wall ${dir#build/test/}"
  done | sort -rn | awk -v count="$count" '
    { cpu += $1; wall += $2; runs++ }
    NR <= count { printf "%8d s CPU %8d s wall  %s\n", $1, $2, $3 }
    END { printf "%8d s CPU %8d s wall  in all, over %d runs and builds\n", cpu, wall, runs }'
}

summary() {
  local passed=0 failed=0 xfail=0 xpass=0 result verdict
  local failures=()
  if [ $# -eq 0 ]; then
    echo "summary: no test runs to judge"
    return 1
  fi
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
  build) build_one "$@" ;;
  costs) costs "$@" ;;
  order) order "$@" ;;
  table) table "$@" ;;
  timed) timed "$@" ;;
  *)
    echo "usage: $0 run|summary|build|costs|order|table|timed ..."
    exit 2
    ;;
esac

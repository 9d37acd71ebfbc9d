#!/usr/bin/env bash
# Run one formal proof of the job tables with SymbiYosys
# usage: dv/formal/run.sh NAME
set -uo pipefail
name=$1
root=$(pwd)
tables=(dv/formal/jobs.txt dv/formal/jobs_long.txt dv/formal/jobs_open.txt)
line=$(grep -hE "^$name[[:space:]]" "${tables[@]}") || { echo "formal: $name: no such job"; exit 1; }
read -r _ top params mode depth engine files <<<"$line"
work=$root/build/formal/$name
rm -rf "$work"
mkdir -p "$work/src"

# Expand file lists into sources, package first. A source written as FILE@NAME=VALUE,... is
# copied with those constants set, such as narrower fields of a unit package.
sources=(rtl/mzp_pkg.sv)
declare -A constants
for item in $files; do
  if [[ $item == *.f ]]; then
    mapfile -t -O "${#sources[@]}" sources < <(grep -v '^\s*$' "$item")
  elif [[ $item == *@* ]]; then
    sources+=("${item%%@*}")
    constants[${item%%@*}]=${item#*@}
  else
    sources+=("$item")
  fi
done
sources+=("dv/formal/$top.sv")

# Let a later source stand in for an earlier one of the same name, such as the stand-ins in
# dv/formal/abstract for the SECDED codec
declare -A last_of
for index in "${!sources[@]}"; do last_of[${sources[$index]##*/}]=$index; done
kept=()
for index in "${!sources[@]}"; do
  [ "${last_of[${sources[$index]##*/}]}" = "$index" ] && kept+=("${sources[$index]}")
done
sources=("${kept[@]}")

# Copy the sources without their concurrent assertion sections, which the proof front end can't
# read; the simulator runs those. A design file also loses the labelled concurrent assertions that
# sit in a generate block, and any other form it holds fails to read. The checks and property
# modules of dv/formal keep theirs, which are written in the form the front end takes.
names=()
for src in "${sources[@]}"; do
  base=${src##*/}
  awk '/^[[:space:]]*\/\/ Assertions[[:space:]]*$/ { skip = 1; next }
       /^endmodule/ { skip = 0 }
       !skip' "$src" >"$work/src/$base"
  for setting in ${constants[$src]:+${constants[$src]//,/ }}; do
    perl -pi -e "s/(localparam\s+int\s+unsigned\s+${setting%%=*}\s*=\s*)[^;]+;/\${1}${setting#*=};/" \
      "$work/src/$base"
  done
  if [[ $src != dv/formal/* ]]; then
    perl -0pi -e 's/^[ \t]*\w+[ \t]*:[ \t]*\n?[ \t]*assert[ \t]+property\b.*?\);[ \t]*$//gms' "$work/src/$base"
  fi
  names+=("$base")
done

# An engine name ending in x maps the cells to gates first and leaves every undefined value
# free in every cycle, such as a read past the end of a vector, which the AIGER engines can't
# take otherwise. Such a job names the failing cycle but writes no trace.
gates=""
case $engine in
  *x) gates="techmap
setundef -anyseq" ;;
esac
case ${engine%x} in
  yices) engine_line="smtbmc yices" ;;
  bitwuzla) engine_line="smtbmc bitwuzla" ;;
  bmc3) engine_line="abc bmc3" ;;
  pdr) engine_line="abc pdr" ;;
  *) echo "formal: $name: unknown engine $engine"; exit 1 ;;
esac
gparams=""
for p in ${params//,/ }; do gparams+=" -G $p"; done

cat >"$work/$name.sby" <<SBY
[options]
mode $mode
depth $depth

[engines]
$engine_line

[script]
read_slang -D FORMAL --top $top$gparams ${names[*]}
prep -top $top
$gates

[files]
$(for n in "${names[@]}"; do echo "src/$n"; done)
SBY

echo "formal: $name ($top, $params) $mode to depth $depth"
cd "$work"
timeout "${FORMAL_TIMEOUT:-600}" sby -f "$name.sby" >"$work/sby.log" 2>&1
rc=$?
status=$(grep -oE 'DONE \((PASS|FAIL|ERROR|UNKNOWN|TIMEOUT)' "$work/sby.log" | tail -1 | cut -d'(' -f2)
if [ $rc -eq 0 ] && [ "$status" = PASS ]; then
  echo "formal: $name PASS"
  exit 0
fi
echo "formal: $name FAIL (status ${status:-none}, exit $rc)"
grep -E 'Assert failed|asserted in frame|ERROR|error:' "$work/sby.log" "$work/$name"/model/design.log 2>/dev/null | head -10
exit 1

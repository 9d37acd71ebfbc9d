#!/usr/bin/env bash
# Equivalence of a routed netlist and its RTL, through the synthesized netlist
# usage: tools/equiv_netlist.sh TOP "FILE_LISTS" "MACRO_LISTS" SYNTH_NETLIST STAGES_DIR ROUTED_NETLIST OUT_DIR
# The first proof takes the RTL to the synthesized netlist after reset, guided by the inner stages
# of the synthesis run that wrote it. The second takes the synthesized netlist to the routed one,
# register by register. The SRAM macros are library cells compared at their pins in both.
# EQUIV_WALL bounds each proof in seconds, EQUIV_THREADS sets the threads.
set -euo pipefail
top=$1
lists=$2
macro_lists=$3
synth_netlist=$4
stages=$5
routed_netlist=$6
out=$7
wall=${EQUIV_WALL:-1800}
threads=${EQUIV_THREADS:-2}

kit=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
lib=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
for file in "$lib" "$synth_netlist" "$routed_netlist"; do
  if [ ! -f "$file" ]; then
    echo "equiv: $file not found"
    exit 1
  fi
done
if [ ! -d "$stages" ]; then
  echo "equiv: stages $stages not found, synthesize with SYNTH_STAGES set"
  exit 1
fi

# The checker refuses inputs in its own folder and paths through links
rm -rf "$out"
mkdir -p "$out/golden" "$out/synth" "$out/routed"
out=$(realpath "$out")
cp "$synth_netlist" "$out/synth/net.v"
cp -r "$stages" "$out/synth/stages"
cp "$routed_netlist" "$out/routed/net.v"

# Libraries of the cells and of every SRAM macro that the routed netlist places
libraries="'$lib'"
for macro in $(grep -ohE '^\s*RM_IHPSG13_[0-9A-Za-z_]+' "$out/routed/net.v" | sort -u); do
  macro_lib=$kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
  if [ ! -f "$macro_lib" ]; then
    echo "equiv: library $macro_lib not found"
    exit 1
  fi
  libraries+=", '$macro_lib'"
done

args=()
for list in $lists; do
  case $list in
    *.f) args+=(-f "$list") ;;
    *) args+=("$list") ;;
  esac
done

# Keep the SRAM macros as black boxes, to be read as library cells
for list in $macro_lists; do
  for file in $(grep -v '^\s*\(#\|//\|$\)' "$list"); do
    args+=("$file")
    for module in $(sed -n 's/^\s*module\s\+\(RM_IHPSG13_[A-Za-z0-9_]\+\).*/\1/p' "$file"); do
      args+=(--blackbox "$module")
    done
  done
done

echo "equiv: $top reference from the RTL"
if ! gatesyn ref --top "$top" --ignore-assertions --findings "$out/golden/findings.txt" \
  -o "$out/golden/ref.v" "${args[@]}" >"$out/golden/ref.log" 2>&1; then
  echo "equiv: reference of $top failed, see $out/golden/ref.log"
  exit 1
fi

# An x of the RTL, such as a read past the end of an array that the reference's findings list,
# may take any value in the netlist
cat >"$out/rtl_synth.yaml" <<EOF
input_paths:
  - ['golden/ref.v']
  - ['synth/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
reset: {rst_n: 0}
reset_cycles: 2
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['synth/stages']
budget_wall_s: $wall
threads: $threads
report_json: 'rtl_synth.json'
log_file: 'rtl_synth.log'
EOF

cat >"$out/synth_routed.yaml" <<EOF
input_paths:
  - ['synth/net.v']
  - ['routed/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
registers: paired
clock: ['clk']
budget_wall_s: $wall
threads: $threads
report_json: 'synth_routed.json'
log_file: 'synth_routed.log'
EOF

# Only an exit status of 0 is a proof
status=0
for job in synth_routed rtl_synth; do
  echo "equiv: $top $job proving, at most $wall s"
  start=$(date +%s)
  set +e
  (cd "$out" && eqcheck --config "$job.yaml") >"$out/$job.out" 2>&1
  result=$?
  set -e
  took=$(( $(date +%s) - start ))
  if [ "$result" -ne 0 ]; then
    echo "equiv: $top $job not proved equal (exit $result) in $took s, see $out/$job.out"
    status=1
  else
    echo "equiv: $top $job proved equal in $took s, $(grep -o 'Verdict: [A-Z]*' "$out/$job.out" | tail -1)"
  fi
done
exit $status

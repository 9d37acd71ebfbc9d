#!/usr/bin/env bash
# Equivalence of a synthesized or routed netlist and its RTL
# usage: tools/equiv_netlist.sh TOP "FILE_LISTS" "MACRO_LISTS" NETLIST STAGES_DIR OUT_DIR
# STAGES_DIR holds the inner stages of the synthesis run that wrote the netlist layout started
# from. EQUIV_WALL bounds the proof in seconds, EQUIV_THREADS sets the threads.
set -euo pipefail
top=$1
lists=$2
macro_lists=$3
netlist=$4
stages=$5
out=$6
wall=${EQUIV_WALL:-1800}
threads=${EQUIV_THREADS:-2}

lib=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
for file in "$lib" "$netlist"; do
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
mkdir -p "$out/golden" "$out/netlist"
out=$(realpath "$out")
cp "$netlist" "$out/netlist/net.v"
cp -r "$stages" "$out/netlist/stages"

args=()
for list in $lists; do
  case $list in
    *.f) args+=(-f "$list") ;;
    *) args+=("$list") ;;
  esac
done

# Keep the SRAM macros as black boxes, compared at their pins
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

# Prove the netlist equal to the RTL after a reset
cat >"$out/job.yaml" <<EOF
input_paths:
  - ['golden/ref.v', 'golden/ref.v.boxes']
  - ['netlist/net.v', 'golden/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$lib']
mode: replace
reset: {rst_n: 0}
reset_cycles: 2
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['netlist/stages']
budget_wall_s: $wall
threads: $threads
report_json: 'report.json'
log_file: 'check.log'
EOF
echo "equiv: $top proving $netlist, at most $wall s"
start=$(date +%s)
set +e
(cd "$out" && eqcheck --config job.yaml) >"$out/equiv.log" 2>&1
status=$?
set -e
took=$(( $(date +%s) - start ))
if [ "$status" -ne 0 ]; then
  echo "equiv: $top not proved equal (exit $status) in $took s, see $out/equiv.log"
  exit 1
fi
echo "equiv: $top proved equal in $took s, $(grep -o 'Verdict: [A-Z]*' "$out/equiv.log" | tail -1)"

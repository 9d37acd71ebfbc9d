#!/usr/bin/env bash
# Equivalence of two versions of one module
# usage: tools/equiv.sh TOP GOLDEN_DIR CANDIDATE_DIR "FILE_LISTS" "MACRO_LISTS" OUT_DIR
# The lists are read in each version's folder. EQUIV_WALL bounds the proof in seconds, and
# EQUIV_THREADS sets the threads of synthesis and proof.
set -euo pipefail
top=$1
golden=$(realpath "$2")
candidate=$(realpath "$3")
lists=$4
macro_lists=$5
out=$6
wall=${EQUIV_WALL:-300}
threads=${EQUIV_THREADS:-2}

lib=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
if [ ! -f "$lib" ]; then
  echo "equiv: cell library $lib not found (set PDK_ROOT)"
  exit 1
fi
rm -rf "$out"
mkdir -p "$out/golden" "$out/candidate"
out=$(realpath "$out")

args=()
for list in $lists; do
  case $list in
    *.f) args+=(-f "$list") ;;
    *) args+=("$list") ;;
  esac
done

# Keep the SRAM macros as black boxes, compared at their pins
for list in $macro_lists; do
  for file in $(cd "$golden" && grep -v '^\s*\(#\|//\|$\)' "$list"); do
    args+=("$file")
    for module in $(sed -n 's/^\s*module\s\+\(RM_IHPSG13_[A-Za-z0-9_]\+\).*/\1/p' "$golden/$file"); do
      args+=(--blackbox "$module")
    done
  done
done

# Read the golden as a word-level reference
echo "equiv: $top reference from $golden"
if ! (cd "$golden" && gatesyn ref --top "$top" --ignore-assertions -o "$out/golden/ref.v" \
  "${args[@]}") >"$out/golden/ref.log" 2>&1; then
  echo "equiv: reference of $top failed, see $out/golden/ref.log"
  exit 1
fi

# Synthesize the candidate and keep its stages as hints for the proof
echo "equiv: $top synthesized from $candidate"
if ! (cd "$candidate" && gatesyn --top "$top" --lib "$lib" --same-polarity --ignore-assertions \
  --threads "$threads" --stages "$out/candidate/stages" -o "$out/candidate/net.v" \
  "${args[@]}") >"$out/candidate/synth.log" 2>&1; then
  echo "equiv: synthesis of $top failed, see $out/candidate/synth.log"
  exit 1
fi

# Prove the candidate's netlist equal to the golden after a reset, with the inputs one folder down
cat >"$out/job.yaml" <<EOF
input_paths:
  - ['golden/ref.v', 'golden/ref.v.boxes']
  - ['candidate/net.v', 'golden/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$lib']
mode: replace
reset: {rst_n: 0}
reset_cycles: 2
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['candidate/stages']
budget_wall_s: $wall
threads: $threads
report_json: 'report.json'
log_file: 'check.log'
EOF
echo "equiv: $top proving, at most $wall s"
set +e
(cd "$out" && eqcheck --config job.yaml) >"$out/equiv.log" 2>&1
status=$?
set -e
if [ "$status" -ne 0 ]; then
  echo "equiv: $top not proved equal (exit $status), see $out/equiv.log"
  exit 1
fi
echo "equiv: $top proved equal, $(grep -o 'Verdict: [A-Z]*' "$out/equiv.log" | tail -1)"

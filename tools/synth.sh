#!/usr/bin/env bash
# Synthesis of one top at the slow corner of IHP SG13G2
# usage: tools/synth.sh TOP "FILE_LISTS" "PARAMETERS" SDC OUT_DIR
set -euo pipefail
top=$1
lists=$2
params=$3
sdc=$4
out=$5

kit=${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref
cells=$kit/sg13g2_stdcell
macros=$kit/sg13g2_sram

if [ ! -f "$sdc" ]; then
  echo "synth: constraints $sdc not found"
  exit 1
fi
mkdir -p "$out"

# Read the cells first, since the first library sets the units
args=(--top "$top" --threads "$(nproc)" --same-polarity)
args+=(--lib "$cells/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
for lib in "$macros"/lib/RM_IHPSG13_*_slow_1p08V_125C.lib; do
  args+=(--lib "$lib")
done

# Give the wire model from the layers, not the library
args+=(--lef "$cells/lef/sg13g2_tech.lef" --lef "$cells/lef/sg13g2_stdcell.lef")
for lef in "$macros"/lef/RM_IHPSG13_*.lef; do
  args+=(--lef "$lef")
done

args+=(--sdc "$sdc" --sdc-dir "$(dirname "$sdc")")
for list in $lists; do
  case $list in
    *.f) args+=(-f "$list") ;;
    *) args+=("$list") ;;
  esac
done
for param in $params; do
  args+=(-G "$param")
done

echo "synth: $top into $out"
gatesyn --run-record "$out/run.json" "${args[@]}" -o "$out/$top.v" 2>&1 | tee "$out/synth.log"
echo "synth: netlist $out/$top.v"

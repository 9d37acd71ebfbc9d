#!/usr/bin/env bash
# Synthesis of one top at the slow corner of IHP SG13G2
# usage: tools/synth.sh TOP "FILE_LISTS" "PARAMETERS" SDC OUT_DIR
# SYNTH_THREADS sets the threads (all cores by default), SYNTH_MEM_MAX_BITS the largest flop array.
set -euo pipefail
top=$1
lists=$2
params=$3
sdc=$4
out=$5

if [ -z "${PDK_ROOT:-}" ]; then
  echo "synth: PDK_ROOT is not set"
  exit 1
fi
if [ ! -f "$sdc" ]; then
  echo "synth: constraints $sdc not found"
  exit 1
fi
mkdir -p "$out"

export SYNTH_THREADS=${SYNTH_THREADS:-$(nproc)}
echo "synth: $top into $out on $SYNTH_THREADS threads"
set +e
gatesyn --run-record "$out/run.json" "$(dirname "$0")/synth.tcl" \
  "$top" "$lists" "$params" "$sdc" "$out" 2>&1 | tee "$out/synth.log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" -ne 0 ]; then
  echo "synth: $top failed with status $status, see $out/synth.log"
  exit "$status"
fi
echo "synth: netlist $out/$top.v, latest paths in $out/estimate.rpt"

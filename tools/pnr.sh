#!/usr/bin/env bash
# Place and route a synthesized netlist under the stock flow
# usage: tools/pnr.sh CONFIG NETLIST WORK_DIR
# PNR_THREADS sets the threads (all cores by default). PNR_RESUME=1 keeps the stages that a
# run on the same netlist has finished and redoes only those after them.
set -euo pipefail
config=$1
netlist=$2
work=$3

for file in "$config" "$netlist"; do
  if [ ! -f "$file" ]; then
    echo "pnr: $file not found"
    exit 1
  fi
done
mkdir -p "$work"

# Take the netlist already read as up to date, so that make resumes at the first stage left
keep=()
if [ -n "${PNR_RESUME:-}" ]; then
  for file in "$work"/results/*/*/base/1_2_yosys.v "$work"/results/*/*/base/1_2_yosys.sdc; do
    [ -f "$file" ] && keep+=(-o "$(realpath "$file")")
  done
fi

# Run the flow from the synthesized netlist with the router in place of openroad
echo "pnr: $config from $netlist"
make -C "$work" -f "${FLOW_HOME:?FLOW_HOME is not set}/Makefile" \
  DESIGN_CONFIG="$(realpath "$config")" \
  SYNTH_NETLIST_FILES="$(realpath "$netlist")" \
  OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="${PNR_THREADS:-$(nproc)}" \
  WORK_HOME="$(realpath "$work")" "${keep[@]}"

#!/usr/bin/env bash
# Draw mutants for one unit and append them to the table
# usage: dv/mutants/draw.sh UNIT N TEST
set -euo pipefail
unit=$1
count=$2
test=$3
table=${MUTANT_TABLE:-dv/mutants/mutants.csv}
work=build/mutants/draw
mkdir -p "$work"

# Seed a fixed byte stream per unit and pool, so that a draw can be repeated
stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# List the lines that can take a fault, from the unit's file list where it has one, split into
# control and data
if [ -f "rtl/mzp_$unit.f" ]; then
  mapfile -t files < <(grep -v '^\s*\(#\|//\|$\)' "rtl/mzp_$unit.f")
else
  files=(rtl/"$unit"/*.sv)
fi
python3 dv/mutants/mutate.py candidates "$table" "${files[@]}" >"$work/$unit.all"
grep '^control' "$work/$unit.all" >"$work/$unit.control" || true
grep '^data' "$work/$unit.all" >"$work/$unit.data" || true
echo "draw: $unit has $(wc -l <"$work/$unit.control") control and $(wc -l <"$work/$unit.data") data lines"

# Take half from control logic, and fill up from the other pool where one runs short
control=$(((count + 1) / 2))
shuf -n "$control" --random-source=<(stream "$unit-control") "$work/$unit.control" >"$work/$unit.picked"
data=$((count - $(wc -l <"$work/$unit.picked")))
shuf -n "$data" --random-source=<(stream "$unit-data") "$work/$unit.data" >>"$work/$unit.picked"
short=$((count - $(wc -l <"$work/$unit.picked")))
if [ "$short" -gt 0 ]; then
  grep -vxFf "$work/$unit.picked" "$work/$unit.control" |
    shuf -n "$short" --random-source=<(stream "$unit-extra") >>"$work/$unit.picked" || true
fi

python3 dv/mutants/mutate.py append "$table" "$unit" "$test" <"$work/$unit.picked"

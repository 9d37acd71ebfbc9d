#!/usr/bin/env bash
# Prove a mutated module equal to the original after reset, by a miter
# usage: dv/mutants/miter.sh UNIT MODULE GOLDEN_DIR CANDIDATE_DIR OUT_DIR
# Each instance of MODULE is taken from the elaborated unit top and compared output by output,
# with both copies started from reset and their unreset registers from zero. MITER_TIMEOUT bounds
# each proof in seconds.
set -euo pipefail
unit=$1
module=$2
golden=$(realpath "$3")
candidate=$(realpath "$4")
out=$5
limit=${MITER_TIMEOUT:-300}
top=mzp_$unit
rm -rf "$out"
mkdir -p "$out"
out=$(realpath "$out")

# Read one version of the unit with its hierarchy, keeping the SRAM macros as black boxes
read_cmd() {
  local dir=$1 files=() list file blackboxes=()
  for list in rtl/mzp_pkg.f rtl/mzp_lib.f "rtl/mzp_$unit.f" rtl/mzp_sim_macros.f; do
    while read -r file; do
      files+=("$dir/$file")
    done < <(grep -v '^\s*\(#\|//\|$\)' "$dir/$list")
  done
  for file in $(grep -v '^\s*\(#\|//\|$\)' "$dir/rtl/mzp_sim_macros.f"); do
    blackboxes+=($(sed -n 's/^\s*module\s\+\(RM_IHPSG13_[A-Za-z0-9_]\+\).*/--blackboxed-module \1/p' \
      "$dir/$file"))
  done
  echo "read_slang --ignore-assertions --keep-hierarchy --top $top ${files[*]} ${blackboxes[*]}"
}

# Find the elaborated instances of the module
read_cmd "$golden" >"$out/list.ys"
echo "ls" >>"$out/list.ys"
yosys -q -l "$out/list.log" "$out/list.ys" >/dev/null
instances=$(sed -n "s/^  \(${module}\(\\\$[^ ]*\)\?\)$/\1/p" "$out/list.log")
if [ -z "$instances" ]; then
  echo "miter: no instance of $module in $top"
  exit 1
fi

status=0
for instance in $instances; do
  name=${instance//[^A-Za-z0-9_]/_}
  dir=$out/$name
  mkdir -p "$dir"

  # Build the miter and start both copies from reset
  {
    read_cmd "$golden"
    echo "hierarchy -top \\$instance"
    echo "proc"
    echo "flatten"
    echo "rename \\$instance gold"
    echo "design -stash gold"
    read_cmd "$candidate"
    echo "hierarchy -top \\$instance"
    echo "proc"
    echo "flatten"
    echo "rename \\$instance gate"
    echo "design -stash gate"
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "miter -equiv -flatten -make_assert gold gate miter"
    echo "hierarchy -top miter"
    echo "opt_clean"
    echo "select -assert-none miter/t:\$__* miter/t:RM_IHPSG13_*"
    echo "sim -clock in_clk -resetn in_rst_n -rstlen 1 -n 1 -w"
    echo "setundef -zero -init"
    echo "write_rtlil $dir/miter.il"
  } >"$dir/miter.ys"
  if ! yosys -q -l "$dir/miter.log" "$dir/miter.ys" >/dev/null 2>&1; then
    echo "miter: $instance could not be built, see $dir/miter.log"
    status=1
    continue
  fi

  # Turn the miter into an and-inverter graph whose outputs flag a difference
  cat >"$dir/aig.ys" <<EOF
read_rtlil $dir/miter.il
prep -top miter
memory_nordff
async2sync
formalff -setundef -clk2ff -ff2anyinit -hierarchy
setundef -undriven -anyseq
flatten
opt -full
techmap
opt -fast
memory_map -formal
formalff -clk2ff -ff2anyinit
simplemap
dffunmap
aigmap
opt_clean
write_aiger -I -B -zinit -map $dir/miter.aim $dir/miter.aig
EOF
  if ! yosys -q -l "$dir/aig.log" "$dir/aig.ys" >/dev/null 2>&1; then
    echo "miter: $instance could not be turned into a graph, see $dir/aig.log"
    status=1
    continue
  fi

  # Prove that no output can rise, by register correspondence and induction
  echo "miter: proving $instance, at most $limit s"
  timeout "$limit" yosys-abc -c "read_aiger $dir/miter.aig; fold; print_stats; dprove -v" \
    >"$dir/prove.log" 2>&1 || true
  if grep -q '^Networks are equivalent' "$dir/prove.log"; then
    echo "miter: $instance proved equal"
  else
    echo "miter: $instance not proved equal, see $dir/prove.log"
    status=1
  fi
done
exit $status

#!/usr/bin/env bash
# Synthesis and timing of one unit of cie_top

set -u
build=$1
unit=$2
root=$3
period=$4
syn_dir=$(cd "$(dirname "$0")" && pwd)
yosys=${YOSYS:-yosys}
sta=${STA:-sta}
openroad=${OPENROAD:-openroad}
python=${PYTHON:-python3}
ports=$root/$build/ports
out=$root/$build/$unit

fail() {
  echo "synth-unit $unit $build: $1"
  exit 1
}

[ -f "$ports/$unit/unit.sdc" ] || fail "no port budgets in $ports/$unit"
module=$(cat "$ports/$unit/module.txt")
top=${module%%\$*}

# record the tree, marked when rtl/ or syn/ differ from the commit
commit=$(git rev-parse --short=12 HEAD 2>/dev/null) || commit=unknown
if [ -n "$(git status --porcelain -- rtl syn 2>/dev/null)" ]; then
  commit="$commit with local changes"
fi

rm -rf "$out"
mkdir -p "$out"
cp "$ports/$unit/unit.sdc" "$ports/$unit/ports.txt" "$out/"

# name the reset ports for the reset timing
reset_ports=$(awk 'NR > 1 && $4 == "reset" { print $2 }' "$out/ports.txt" | tr '\n' ' ')
[ -n "$reset_ports" ] || fail "no reset port in $out/ports.txt"

echo "synth-unit $unit $build: synthesizing $top with Yosys, log in $out/yosys.log"
start=$(date +%s)
BUILD=$build SYNTH_OUT=$out CLOCK_PERIOD=$period UNIT_MODULE=$module \
  "$yosys" -q -l "$out/yosys.log" -c "$syn_dir/synth.tcl" > /dev/null \
  || fail "Yosys failed, see $out/yosys.log"
synth_end=$(date +%s)

echo "synth-unit $unit $build: timing with OpenSTA"
BUILD=$build SYNTH_OUT=$out UNIT_TOP=$top UNIT_SDC=$out/unit.sdc UNIT_RESET="$reset_ports" \
  "$sta" -no_init -exit "$syn_dir/sta.tcl" > "$out/sta.log" 2>&1 \
  || { tail -20 "$out/sta.log"; fail "OpenSTA failed"; }
sta_end=$(date +%s)

echo "synth-unit $unit $build: repairing slew and capacitance with OpenROAD, then timing"
BUILD=$build SYNTH_OUT=$out UNIT_TOP=$top UNIT_SDC=$out/unit.sdc UNIT_RESET="$reset_ports" \
  "$openroad" -no_init -no_splash -exit "$syn_dir/repair.tcl" > "$out/repair.log" 2>&1 \
  || { tail -20 "$out/repair.log"; fail "OpenROAD repair failed"; }
grep -q "^repair $build: done" "$out/repair.log" \
  || { tail -20 "$out/repair.log"; fail "OpenROAD repair did not finish"; }
repair_end=$(date +%s)

"$python" "$syn_dir/unit_report.py" --build "$build" --unit "$unit" --top "$top" --dir "$out" \
  --commit "$commit" --synth-seconds $((synth_end - start)) --sta-seconds $((sta_end - synth_end)) \
  --repair-seconds $((repair_end - sta_end))

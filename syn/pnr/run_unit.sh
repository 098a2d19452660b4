#!/usr/bin/env bash
# Layout of one unit of cie_top with the OpenROAD flow, then its sign-off checks

set -u
build=$1
unit=$2
ports=$3
root=$4
pnr_dir=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$pnr_dir/../.." && pwd)
work=$root/$build/$unit
cell_limit=${PNR_CELL_LIMIT:-75000}

verdict() {
  echo "pnr $unit $build: $1" | tee -a "$work/verdict.txt"
  [ "$1" = passed ]
  exit
}

rm -rf "$work"
mkdir -p "$work"
[ -f "$ports/$unit/ports.txt" ] || verdict "failed: no port table in $ports/$unit"
module=$(cat "$ports/$unit/module.txt")
module=${module%%\$*}
flow=(make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$pnr_dir/config.mk" WORK_HOME="$work" PNR_REPO="$repo"
  PNR_BUILD="$build" PNR_UNIT="$unit" PNR_MODULE="$module"
  PNR_PORTS_TABLE="$ports/$unit/ports.txt" NUM_CORES="${PNR_CORES:-$(nproc)}")
reports=$work/reports/asap7/$unit/$build

# record the tree, marked when rtl/ or syn/ differ from the commit
commit=$(git -C "$repo" rev-parse --short=12 HEAD 2>/dev/null) || commit=unknown
if [ -n "$(git -C "$repo" status --porcelain -- rtl syn 2>/dev/null)" ]; then
  commit="$commit with local changes"
fi
echo "pnr $unit $build: tree $commit" > "$work/verdict.txt"

# synthesize and count the cells
echo "pnr $unit $build: synthesizing $module, log in $work/flow.log"
start=$(date +%s)
TMPDIR=/tmp "${flow[@]}" synth > "$work/flow.log" 2>&1 \
  || { tail -20 "$work/flow.log"; verdict "failed: synthesis stopped, see $work/flow.log"; }
cells=$(awk -v top="=== $module ===" '$0 == top { found = 1 } found && $NF == "cells" { print $1; exit }' \
  "$reports/synth_stat.txt")
[ -n "$cells" ] || verdict "failed: no cell count in $reports/synth_stat.txt"
echo "pnr $unit $build: $cells cells after synthesis" | tee -a "$work/verdict.txt"

# A unit of about 60,000 cells takes 18 GB to route, so a larger one is not
# laid out whole here, and none has a reduced size or a split of its own.
if [ "$cells" -gt "$cell_limit" ]; then
  verdict "failed: $cells cells, more than the $cell_limit that are laid out whole"
fi

# run the flow to the final layout
echo "pnr $unit $build: placing and routing"
TMPDIR=/tmp "${flow[@]}" >> "$work/flow.log" 2>&1 \
  || { tail -20 "$work/flow.log"; verdict "failed: the flow stopped, see $work/flow.log"; }
flow_end=$(date +%s)
echo "pnr $unit $build: flow $(( (flow_end - start) / 60 )) min" >> "$work/verdict.txt"

# check the routed result at both corners
"${flow[@]}" run RUN_SCRIPT="$pnr_dir/check.tcl" RUN_LOG_NAME_STEM=check > "$work/check.log" 2>&1 \
  || { tail -20 "$work/check.log"; verdict "failed: the checks did not run, see $work/check.log"; }
grep "^pnr $unit $build: " "$work/check.log" | grep -v ": passed$\|: failed: " >> "$work/verdict.txt"
result=$(grep "^pnr $unit $build: \(passed\|failed: .*\)$" "$work/check.log" | tail -n 1)
[ -n "$result" ] || verdict "failed: the checks gave no result, see $work/check.log"
cat "$work/verdict.txt"
verdict "${result#pnr $unit $build: }"

#!/usr/bin/env bash
# usage: tools/netlist.sh UNIT FILELIST OUTDIR [STAGES]
# synthesis as make synth runs it, without judging the slack, for the equivalence check and the
# gate-level simulation
set -euo pipefail

unit=$1
filelist=$2
outdir=$3
stages=${4:--}

source "$(dirname "$0")/libs.sh"
mkdir -p "$outdir"
[[ $stages == - ]] || rm -rf "$stages"

status=0
/usr/bin/time -v -o "$outdir/synth.time" \
  gatesyn tools/netlist.tcl "$stages" "$unit" "$filelist" "$outdir" "${asap7_libs[@]}" \
  >"$outdir/synth.log" 2>&1 || status=$?
if [[ $status -ne 0 ]]; then
  tail -n 30 "$outdir/synth.log" >&2
  echo "netlist: synthesis of $unit failed with exit status $status" >&2
  exit 1
fi

cells=$(sed -nE 's/.*\[FLOW-040\] ([0-9]+) cells.*/\1/p' "$outdir/synth.log")
if [[ -z $cells || ! -s $outdir/$unit.v ]]; then
  echo "netlist: no netlist or cell count for $unit in $outdir" >&2
  exit 1
fi
{
  echo "unit $unit"
  echo "cells $cells"
  echo "synth_wall $(sed -nE 's/.*Elapsed \(wall clock\) time.*: (.*)/\1/p' "$outdir/synth.time")"
  echo "synth_peak_kb $(sed -nE 's/.*Maximum resident set size \(kbytes\): (.*)/\1/p' "$outdir/synth.time")"
} >"$outdir/netlist.txt"
cat "$outdir/netlist.txt"

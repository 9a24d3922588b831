#!/usr/bin/env bash
# usage: tools/synth.sh UNIT FILELIST OUTDIR
set -euo pipefail

unit=$1
filelist=$2
outdir=$3

if [[ -z "${FLOW_HOME:-}" ]]; then
  echo "synth: FLOW_HOME is not set, so the ASAP7 libraries cannot be found" >&2
  exit 1
fi
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$outdir"

# standard cells first, since the first library sets the time unit, then the macros
libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$name")
done
for macro in "$lib_dir"/fakeram*.lib "$lib_dir"/fakeregfile*.lib; do
  libs+=("$macro")
done

status=0
gatesyn tools/synth.tcl "$unit" "$filelist" "$outdir" "${libs[@]}" >"$outdir/synth.log" 2>&1 ||
  status=$?
if [[ $status -ne 0 ]]; then
  tail -n 30 "$outdir/synth.log" >&2
  echo "synth: $unit failed with exit status $status" >&2
  exit 1
fi

# the run summary line, for example
#   [FLOW-040] 86 cells, 1 of them registers, area 412.4; the clock of 2500 ps is met with 1345 ps to spare
summary=$(grep -F '[FLOW-040]' "$outdir/synth.log" || true)
cells=$(sed -nE 's/.*\[FLOW-040\] ([0-9]+) cells.*/\1/p' <<<"$summary")
area=$(sed -nE 's/.* area ([0-9.]+);.*/\1/p' <<<"$summary")
if [[ $summary =~ met\ with\ ([0-9.]+)\ ps ]]; then
  slack=${BASH_REMATCH[1]}
elif [[ $summary =~ (missed|short)\ by\ ([0-9.]+)\ ps ]]; then
  slack=-${BASH_REMATCH[2]}
else
  slack=
fi
if [[ -z $cells || -z $slack || -z $area ]]; then
  echo "synth: no timing summary could be read from $outdir/synth.log" >&2
  grep -F 'FLOW-04' "$outdir/synth.log" >&2 || true
  exit 1
fi

if [[ ! -f $outdir/negative.txt ]]; then
  echo "synth: $outdir/negative.txt is missing, so negative endpoints cannot be counted" >&2
  exit 1
fi
negative=$(grep -c '^Endpoint .* slack -' "$outdir/negative.txt" || true)

{
  echo "unit $unit"
  echo "cells $cells"
  echo "area_um2 $area"
  echo "worst_slack_ps $slack"
  echo "negative_endpoints $negative"
} | tee "$outdir/summary.txt"

if [[ ${slack%%.*} == -* ]]; then
  echo "synth: $unit misses the clock by ${slack#-} ps" >&2
  exit 1
fi

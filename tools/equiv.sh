#!/usr/bin/env bash
# usage: tools/equiv.sh UNIT FILELIST OUTDIR [ROUTED_NETLIST [HINTS]]
# proves the synthesized netlist of UNIT, or the routed netlist given, equal to its RTL and writes
# OUTDIR/result.txt; only exit 0 of eqcheck passes
set -uo pipefail

unit=$1
filelist=$2
outdir=$(realpath -m "$3")
routed=${4:-}
hints=${5:-}
budget=${EQUIV_BUDGET:-1800}
tools=$(realpath "$(dirname "$0")")

source "$tools/libs.sh" || exit 1

# eqcheck refuses inputs in its working folder and paths through links: inputs go one folder
# below the real one
inputs=$outdir/in
rm -rf "$outdir"
mkdir -p "$inputs"
result=$outdir/result.txt
kind=${routed:+routed}
kind=${kind:-synthesized}

# outcome and the facts gathered so far, one "key value" line each
finish() {
  {
    echo "unit $unit"
    echo "netlist $kind"
    echo "outcome $1"
    echo "exit ${check_status:--}"
    echo "cells ${cells:--}"
    echo "synth_wall ${synth_wall:--}"
    echo "check_wall ${check_wall:--}"
    echo "check_peak_kb ${check_peak:--}"
    echo "golden_x ${golden_x:--}"
    echo "x_defaults ${x_defaults:--}"
    echo "unknowns ${unknowns:--}"
    echo "verdict ${verdict:--}"
  } >"$result"
  echo "equiv $unit ($kind): $1"
  [[ $1 == equivalent ]]
  exit $?
}

# netlist
if [[ -n $routed ]]; then
  if [[ ! -f $routed ]]; then
    echo "equiv: no routed netlist of $unit at $routed" >&2
    finish "no routed netlist"
  fi
  cp "$routed" "$inputs/$unit.v"
  if [[ -n $hints && -d $hints ]]; then
    cp -r "$hints" "$inputs/stages"
  fi
  cells=$(grep -cE '^\s*([A-Za-z0-9]+_ASAP7_75t_[RLS]|fake[a-z0-9_]+)\s' "$inputs/$unit.v")
else
  if ! "$tools/netlist.sh" "$unit" "$filelist" "$inputs" "$inputs/stages" >/dev/null; then
    finish "synthesis failed"
  fi
  cells=$(sed -nE 's/^cells (.*)/\1/p' "$inputs/netlist.txt")
  synth_wall=$(sed -nE 's/^synth_wall (.*)/\1/p' "$inputs/netlist.txt")
fi

# reference: the RTL as read, macros as boxes
sources=()
while read -r line; do
  line=${line%%#*}
  line=${line//[[:space:]]/}
  [[ -n $line ]] && sources+=("$line")
done <"$filelist"
lib_args=()
for lib in "${asap7_libs[@]}"; do
  lib_args+=(--lib "$lib")
done
if ! gatesyn ref --top "$unit" "${lib_args[@]}" -o "$inputs/ref.v" \
  --findings "$inputs/findings.txt" "${sources[@]}" >"$outdir/ref.log" 2>&1; then
  tail -n 20 "$outdir/ref.log" >&2
  finish "reference refused"
fi

# every x of the reference stays free, so the netlist has to agree whatever it holds, and none may
# come from the RTL. gatesyn ref writes the default of a choice between branches that exclude each
# other as x, counted apart as x_defaults. Such a default, any other x, a z, an undriven net or a
# case without a default fails the unit
golden_x=free
found=$(grep -E '^(x|z|undriven|full_case|parallel_case) ' "$inputs/findings.txt" |
  paste -sd ';' -)
read -r x_defaults x_other < <(awk '
  /^ *\\\$[a-z_0-9]+ / { cell = $1 }
  /^ *assign / { cell = "assign" }
  /[0-9]+'"'"'b[01xz]*[xz]/ { if (cell == "\\$pmux" && $1 ~ /^\.A\(/) defaults++; else other++ }
  END { print defaults + 0, other + 0 }' "$inputs/ref.v")
if ((x_defaults > 0)); then
  found+="${found:+;}x defaults $x_defaults"
fi
if ((x_other > 0)); then
  found+="${found:+;}x constants $x_other"
fi
unknowns=${found:-none}
if [[ -n $found ]]; then
  echo "equiv: unknown values in the RTL of $unit: $found" >&2
  finish "unknown in the reference"
fi

quoted() {
  local item out=
  for item in "$@"; do
    out+="${out:+, }'$item'"
  done
  echo "[$out]"
}

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/$unit.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: $(quoted "${asap7_libs[@]}")"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  [[ -d $inputs/stages ]] && echo "hints: ['in/stages']"
  echo "budget_wall_s: $budget"
  echo "threads: ${EQUIV_THREADS:-2}"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >"$outdir/job.yaml"

check_status=0
(cd "$outdir" && /usr/bin/time -v -o check.time timeout $((budget + 300)) \
  eqcheck --config job.yaml >eqcheck.out 2>&1) || check_status=$?
check_wall=$(sed -nE 's/.*Elapsed \(wall clock\) time.*: (.*)/\1/p' "$outdir/check.time")
check_peak=$(sed -nE 's/.*Maximum resident set size \(kbytes\): (.*)/\1/p' "$outdir/check.time")
verdict=$(grep -oE 'Verdict: .*' "$outdir/eqcheck.out" | tail -n 1 | cut -c1-200)

case $check_status in
  0) finish equivalent ;;
  1) finish "not equivalent" ;;
  2) finish "no answer" ;;
  3) finish "netlist refused" ;;
  4) finish "job refused" ;;
  5) finish "checker could not run" ;;
  124) finish "timed out" ;;
  *) finish "checker ended with status $check_status" ;;
esac

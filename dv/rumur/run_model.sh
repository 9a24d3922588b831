#!/usr/bin/env bash
# usage: run_model.sh MODEL.m OUTDIR TIMEOUT [CONSTANT]
# With CONSTANT the model is checked with that constant set true and must end in an error trace.
set -euo pipefail

model=$1
outdir=$2
limit=$3
variant=${4:-}

mkdir -p "$outdir"
name=$(basename "$model" .m)${variant:+.$variant}
source_file=$outdir/$name.m

if [[ -n $variant ]]; then
  grep -q "^  $variant: false;" "$model" || { echo "model: $model has no constant $variant"; exit 1; }
  sed "s/^  $variant: false;/  $variant: true;/" "$model" >"$source_file"
else
  cp "$model" "$source_file"
fi

rumur --threads 2 --output "$outdir/$name.c" "$source_file"
cc -O2 -mcx16 -o "$outdir/$name" "$outdir/$name.c" -lpthread

status=0
timeout "$limit" "$outdir/$name" >"$outdir/$name.log" 2>&1 || status=$?
states=$(grep -oE '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$outdir/$name.log" || true)

if [[ $status -eq 124 ]]; then
  echo "model $name: not finished within $limit s, so it must be cut down"
  exit 1
fi
if [[ -z $variant ]]; then
  if [[ $status -eq 0 ]] && grep -q 'No error found' "$outdir/$name.log"; then
    echo "model $name: no error, $states"
    exit 0
  fi
  grep -E 'failed|error' "$outdir/$name.log" | head -5
  echo "model $name: failed (exit status $status), trace in $outdir/$name.log"
  exit 1
fi
if grep -qE 'read of undefined value|out of range' "$outdir/$name.log"; then
  echo "model $name: the run stopped on a modelling error, not on a property"
  exit 1
fi
if grep -qE 'error trace|property .* violated' "$outdir/$name.log"; then
  echo "model $name: counterexample as expected: $(grep -m1 -E 'failed$|violated:$|Assertion failed' "$outdir/$name.log" | sed 's/^[[:space:]]*//')"
  exit 0
fi
echo "model $name: expected a counterexample, found none (exit status $status)"
exit 1

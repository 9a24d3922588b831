#!/usr/bin/env bash
# usage: run_formal.sh BUILD_DIR JOBS TIMEOUT_S PROOF.sby...
set -u

mkdir -p "$1/formal"
build=$(cd "$1" && pwd)
jobs=$2
limit=$3
shift 3
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$build/formal
job_count=${KYL_FORMAL_JOB_COUNT:-4}
circulant_count=${KYL_FORMAL_CIRCULANT_COUNT:-16}
layer_edges=${KYL_FORMAL_LAYER_EDGES:-4}
column_bits=${KYL_FORMAL_COLUMN_BITS:-4}
track_bits=${KYL_FORMAL_TRACK_BITS:-6}

for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla; do
  command -v $tool >/dev/null || { echo "formal: $tool is not installed"; exit 1; }
done
[ $# -gt 0 ] || { echo "formal: no proofs in dv/formal"; exit 1; }

# the job table proofs run with a small job count, set in a copy of the package
sed -E "s/(NUM_JOBS +=) 128;/\1 $job_count;/" "$root/rtl/kyl_pkg.sv" >"$out/kyl_pkg.sv"
grep -Eq "NUM_JOBS += $job_count;" "$out/kyl_pkg.sv" ||
  { echo "formal: NUM_JOBS not found in rtl/kyl_pkg.sv"; exit 1; }

# the soft pass proof runs with short lists, short layers and few columns, set in copies of
# both packages
sed -E -e "s/(MAX_CIRC +=) 1024;/\1 $circulant_count;/" -e "s/(COL_W +=) 8;/\1 $column_bits;/" \
  "$out/kyl_pkg.sv" >"$out/kyl_pkg_soft.sv"
sed -E "s/(MAX_LAYER_EDGES +=) 192;/\1 $layer_edges;/" "$root/rtl/kyl_soft_pkg.sv" >"$out/kyl_soft_pkg.sv"
grep -Eq "MAX_CIRC += $circulant_count;" "$out/kyl_pkg_soft.sv" ||
  { echo "formal: MAX_CIRC not found in rtl/kyl_pkg.sv"; exit 1; }
grep -Eq "COL_W += $column_bits;" "$out/kyl_pkg_soft.sv" ||
  { echo "formal: COL_W not found in rtl/kyl_pkg.sv"; exit 1; }
grep -Eq "MAX_LAYER_EDGES += $layer_edges;" "$out/kyl_soft_pkg.sv" ||
  { echo "formal: MAX_LAYER_EDGES not found in rtl/kyl_soft_pkg.sv"; exit 1; }

# the decision proof of the tracking engine runs with narrow accumulators, set in a copy of the
# package
sed -E "s/(TRACK_ACC_W +=) 16;/\1 $track_bits;/" "$root/rtl/kyl_pkg.sv" >"$out/kyl_pkg_track.sv"
grep -Eq "TRACK_ACC_W += $track_bits;" "$out/kyl_pkg_track.sv" ||
  { echo "formal: TRACK_ACC_W not found in rtl/kyl_pkg.sv"; exit 1; }

# every proof runs its prove task, and its cover task to show that the assumptions leave the
# checked events reachable
runs=()
for proof in "$@"; do
  name=$(basename "$proof" .sby)
  grep -q '^prove: mode prove' "$proof" ||
    { echo "formal: $name has no prove task"; exit 1; }
  runs+=("$proof prove" "$proof cover")
done

# Under a make with a job server, the runs share its -j with its other jobs. The first run to lock
# own_slot takes the slot of the make recipe, and every other run waits for a token.
jobserver_reader= jobserver_writer=
for word in ${MAKEFLAGS:-}; do
  case $word in
    --jobserver-auth=fifo:*)
      jobserver_reader=${word#*=fifo:} jobserver_writer=$jobserver_reader ;;
    --jobserver-auth=*,*)
      fds=${word#*=}
      [ -e "/dev/fd/${fds%,*}" ] && [ -e "/dev/fd/${fds#*,}" ] &&
        jobserver_reader=/dev/fd/${fds%,*} jobserver_writer=/dev/fd/${fds#*,} ;;
  esac
done
export jobserver_reader jobserver_writer

run_one() {
  proof=$1 task=$2 out=$3 limit=$4
  name=$(basename "$proof" .sby)
  dir=$out/${name}_$task
  token=
  exec 9>"$out/own_slot.lock"
  # A read that times out just after it takes a token still returns 142 with the token in
  # hand, so the token and not the status says whether a slot was taken.
  while [ -n "$jobserver_reader" ] && ! flock -n 9; do
    IFS= read -r -t 1 -N 1 token <"$jobserver_reader"
    [ -n "$token" ] && { exec 9>&-; break; }
  done
  start=$(date +%s)
  # the proofs name their files relative to dv/formal
  (cd "$(dirname "$proof")" &&
    TMPDIR=/tmp timeout "$limit" sby -f -d "$dir" "$(basename "$proof")" "$task") >"$dir.log" 2>&1
  rc=$?
  [ -n "$token" ] && printf '%s' "$token" >"$jobserver_writer"
  exec 9>&-
  status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null)
  [ $rc -eq 124 ] && status=TIMEOUT
  echo "formal $name $task: ${status:-ERROR} in $(($(date +%s) - start)) s"
  [ "$status" = PASS ]
}
export -f run_one

printf '%s\n' "${runs[@]}" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$2" "$3" "$0" "$1"' "$out" "$limit" >"$out/summary.txt"
rc=$?
sort "$out/summary.txt"
if [ $rc -ne 0 ] || grep -vq ': PASS in' "$out/summary.txt"; then
  echo "formal failed"
  exit 1
fi
echo "formal passed"

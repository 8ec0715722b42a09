#!/usr/bin/env bash
# Run the SymbiYosys proofs in formal/
#
# Usage: scripts/formal.sh [BUILD_DIR] [PROOF ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-$root/build/formal}")
shift || true
# Every process of a proof gets the same CPU time on any host, so a verdict
# does not depend on the host's cores. The limit is about nine times the
# slowest task's CPU time on an idle host, because CPU time itself grows
# about threefold when CI runs the coverage and mutant builds alongside. The
# wall-clock limit only catches a hang. Two tasks run at once, which any CI
# host can take.
cpu_limit=${FORMAL_CPU_LIMIT:-900}
wall_limit=${FORMAL_TIMEOUT:-3600}
jobs=${FORMAL_JOBS:-2}
export TMPDIR=/tmp
TIMEFORMAT="%R %U %S"

command -v sby >/dev/null || { echo "formal: sby is not installed"; exit 1; }
mkdir -p "$build"
cd "$root/formal"

# Pick the proofs, every one unless some are named
proofs=(*.sby)
if [ "$#" -gt 0 ]; then
  proofs=()
  for name in "$@"; do
    proofs+=("${name%.sby}.sby")
  done
fi
[ -e "${proofs[0]}" ] || { echo "formal: no .sby file in formal/"; exit 1; }

# Run one task and leave its verdict line in BUILD/NAME_TASK.result
run_task() {
  local proof=$1 task=$2 name=${1%.sby}
  local config mode depth engine scope workdir log rc wall user system cpu result
  config=$(sby --dumpcfg "$proof" "$task")
  mode=$(awk '$1 == "mode" { print $2 }' <<<"$config")
  depth=$(awk '$1 == "depth" { print $2 }' <<<"$config")
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' <<<"$config")
  depth=${depth:-20}
  workdir="$build/${name}_$task"
  log="$build/${name}_$task.log"

  # Describe what a pass means for this task
  case "$mode/$engine" in
    prove/abc*) scope="unbounded ($engine)" ;;
    prove/*) scope="unbounded (k-induction, $engine, depth $depth)" ;;
    bmc/*) scope="bounded to $depth cycles ($engine)" ;;
    cover/*) scope="every cover reached within $depth cycles ($engine)" ;;
    *) scope="$mode ($engine)" ;;
  esac

  # Run the task under the CPU and wall-clock limits
  echo "formal: $name $task started, $scope"
  rc=0
  { time (ulimit -t "$cpu_limit"; timeout --kill-after=10 "$wall_limit" \
    sby -f "$proof" -d "$workdir" "$task" >"$log" 2>&1); } 2>"$workdir.time" || rc=$?
  read -r wall user system <"$workdir.time"
  cpu=$(awk -v u="$user" -v s="$system" 'BEGIN { printf "%.0f", u + s }')

  # Read the result, counting a limit or a missing status as a failure
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    result=TIMEOUT
  elif grep -qE "returncode=(-24|-9|152|137)\)" "$log"; then
    result=CPU-LIMIT
  elif [ -f "$workdir/status" ]; then
    result=$(cut -d' ' -f1 "$workdir/status")
  else
    result=ERROR
  fi
  echo "formal: $name $task $result in ${wall%.*} s wall, $cpu s CPU, $scope" | tee "$workdir.result"
  if [ "$result" != PASS ]; then
    grep -E "failed assertion|unreached cover|ERROR|Assert failed|counterexample" "$log" | head -20 || true
    echo "formal: see $log"
  fi
}

# List the tasks and start them, a fixed number at a time
tasks=()
for proof in "${proofs[@]}"; do
  for task in $(sby --dumptasks "$proof"); do
    tasks+=("$proof $task")
    rm -f "$build/${proof%.sby}_$task.result"
  done
done
echo "formal: ${#tasks[@]} tasks, $jobs at a time, $cpu_limit s of CPU per process"

# Take a slot of the make jobserver for each task, when make gives one, so
# that the proofs share the cores with the other targets of make ci
export -f run_task
export build cpu_limit wall_limit TIMEFORMAT

start=$SECONDS
running=0
for entry in "${tasks[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
  python3 "$root/dv/common/jobs.py" run bash -euo pipefail -c 'run_task "$@"' run_task $entry &
  running=$((running + 1))
done
wait || true

# Collect the verdicts; a task with no verdict line failed to run
status=0
for entry in "${tasks[@]}"; do
  set -- $entry
  result="$build/${1%.sby}_$2.result"
  if [ ! -f "$result" ] || ! grep -q " PASS in " "$result"; then
    echo "formal: ${1%.sby} $2 did not pass"
    status=1
  fi
done

if [ "$status" -ne 0 ]; then
  echo "formal: failed after $((SECONDS - start)) s"
else
  echo "formal: every proof passed in $((SECONDS - start)) s"
fi
exit "$status"

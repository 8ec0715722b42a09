#!/usr/bin/env bash
# Run every SymbiYosys proof in formal/
#
# Usage: scripts/formal.sh [BUILD_DIR]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-$root/build/formal}")
# Each proof is meant to finish in two minutes; the margin covers a slow host
limit=${FORMAL_TIMEOUT:-180}
export TMPDIR=/tmp

command -v sby >/dev/null || { echo "formal: sby is not installed"; exit 1; }
mkdir -p "$build"
cd "$root/formal"

proofs=(*.sby)
[ -e "${proofs[0]}" ] || { echo "formal: no .sby file in formal/"; exit 1; }

status=0
for proof in "${proofs[@]}"; do
  name=${proof%.sby}
  for task in $(sby --dumptasks "$proof"); do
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

    # Run the task, cut at the time limit
    echo "formal: $name $task, $scope"
    start=$SECONDS
    rc=0
    timeout --kill-after=10 "$limit" sby -f "$proof" -d "$workdir" "$task" >"$log" 2>&1 || rc=$?
    elapsed=$((SECONDS - start))

    # Read the result, counting a time-out or a missing status as a failure
    if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
      result=TIMEOUT
    elif [ -f "$workdir/status" ]; then
      result=$(cut -d' ' -f1 "$workdir/status")
    else
      result=ERROR
    fi
    echo "formal: $name $task $result in ${elapsed} s, $scope"
    if [ "$result" != PASS ]; then
      grep -E "failed assertion|unreached cover|ERROR|Assert failed|counterexample" "$log" | head -20 || true
      echo "formal: see $log"
      status=1
    fi
  done
done

if [ "$status" -ne 0 ]; then
  echo "formal: failed"
else
  echo "formal: every proof passed"
fi
exit "$status"

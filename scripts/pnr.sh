#!/usr/bin/env bash
# Lay out units of ptr_top with the OpenROAD flow at the minimum sizes
#
# Usage: scripts/pnr.sh BUILD_DIR UNIT...
#
# Every unit is laid out, also after another has failed, PNR_JOBS at a time
# (default 1) with NUM_CORES threads each (default 4). The summary then
# reads every run, and the script fails if a flow failed or a run is not
# clean.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
source "$root/scripts/unit_params.sh"
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
export TMPDIR=/tmp
cores=${NUM_CORES:-4}
jobs=${PNR_JOBS:-1}

# Run the whole flow of one unit in its own folder and write its exit status
lay_out() {
  local unit=$1 run=$2 params status=0
  params=$(unit_params "$root/rtl/$unit.v")
  rm -f "$run/flow.status"

  # Clear the flow's folders of an earlier run
  # The flow's make skips a step whose output is newer than its inputs, and
  # it neither tracks syn/config.mk nor removes the log of a final report
  # that failed, so a kept folder can pass with the reports of an older layout.
  rm -rf "$run/results" "$run/logs" "$run/reports" "$run/objects"

  echo "pnr: $unit with ${params:-default sizes }in $run ($(date +%H:%M))"
  (cd "$run" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" VERILOG_TOP_PARAMS="$params" NUM_CORES="$cores" >flow.log 2>&1) || status=$?
  echo "$status" >"$run/flow.status"
  if [ "$status" -eq 0 ]; then
    echo "pnr: $unit finished ($(date +%H:%M))"
  else
    echo "pnr: $unit failed ($(date +%H:%M)), last lines of $run/flow.log:"
    tail -20 "$run/flow.log"
  fi
}

runs=()
for unit in "$@"; do
  [ -f "$root/rtl/$unit.v" ] || { echo "pnr: no unit $unit"; exit 1; }
  runs+=("$build/$unit")
done

running=0
for run in "${runs[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  mkdir -p "$run"
  lay_out "$(basename "$run")" "$run" &
  running=$((running + 1))
done
wait

# Summarize every run, then fail on any flow that did not finish
summary=0
python3 "$root/syn/pnr_report.py" "${runs[@]}" || summary=$?
failed=()
for run in "${runs[@]}"; do
  [ "$(cat "$run/flow.status" 2>/dev/null)" = 0 ] || failed+=("$(basename "$run")")
done
if [ "${#failed[@]}" -gt 0 ]; then
  echo "pnr: the flow failed for ${failed[*]}"
  exit 1
fi
exit "$summary"

#!/usr/bin/env bash
# Lay out units of ptr_top with the OpenROAD flow at the minimum sizes
#
# Usage: scripts/pnr.sh BUILD_DIR UNIT...
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
source "$root/scripts/unit_params.sh"
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
export TMPDIR=/tmp
cores=${NUM_CORES:-4}

runs=()
for unit in "$@"; do
  source_file="$root/rtl/$unit.v"
  [ -f "$source_file" ] || { echo "pnr: no unit $unit"; exit 1; }

  params=$(unit_params "$source_file")

  # Run the whole flow in the unit's own folder
  run="$build/$unit"
  mkdir -p "$run"
  echo "pnr: $unit with ${params:-default sizes}in $run ($(date +%H:%M))"
  if ! (cd "$run" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" VERILOG_TOP_PARAMS="$params" NUM_CORES="$cores" >flow.log 2>&1); then
    echo "pnr: $unit failed, last lines of $run/flow.log:"
    tail -20 "$run/flow.log"
    exit 1
  fi
  echo "pnr: $unit finished ($(date +%H:%M))"
  runs+=("$run")
done

# Summarize every run
python3 "$root/syn/pnr_report.py" "${runs[@]}"

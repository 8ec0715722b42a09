#!/usr/bin/env bash
# Floorplan units with the OpenROAD flow and check their power grid
#
# Usage: scripts/grid.sh BUILD_DIR UNIT... [VARIABLE=value...]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
source "$root/scripts/unit_params.sh"
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
export TMPDIR=/tmp
cores=${NUM_CORES:-1}

# Split the units from the flow settings
units=()
settings=()
for arg in "$@"; do
  if [[ $arg == *=* ]]; then
    settings+=("$arg")
  else
    units+=("$arg")
  fi
done

failed=0
for unit in "${units[@]}"; do
  source_file="$root/rtl/$unit.v"
  [ -f "$source_file" ] || { echo "grid: no unit $unit"; exit 1; }

  params=$(unit_params "$source_file")
  run="$build/$unit"
  mkdir -p "$run"
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    DESIGN_NAME="$unit" VERILOG_TOP_PARAMS="$params" NUM_CORES="$cores" "${settings[@]}")

  # Run the flow through the power grid
  echo "grid: $unit floorplan ${settings[*]} in $run ($(date +%H:%M))"
  if ! (cd "$run" && "${flow[@]}" floorplan >floorplan.log 2>&1); then
    echo "grid: $unit failed, last lines of $run/floorplan.log:"
    tail -20 "$run/floorplan.log"
    exit 1
  fi

  # Check the grid on the floorplan
  value() {
    (cd "$run" && "${flow[@]}" "print-$1" 2>/dev/null) | grep "^$1:" | sed "s/^$1: //"
  }
  echo "grid: $unit check ($(date +%H:%M))"
  if ! (cd "$run" && TECH_LEF=$(value TECH_LEF) SC_LEF=$(value SC_LEF) ADDITIONAL_LEFS=$(value ADDITIONAL_LEFS) \
    GRID_DB=results/asap7/ptr/base/2_floorplan.odb GRID_REPORTS=reports/asap7/ptr/base \
    openroad -threads 1 -no_splash -exit "$root/syn/grid_check.tcl" >grid.log 2>&1); then
    failed=1
  fi
  grep "^grid:" "$run/grid.log" || tail -20 "$run/grid.log"
done
exit $failed

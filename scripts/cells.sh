#!/usr/bin/env bash
# Count the cells of units synthesized alone and time them
#
# Usage: scripts/cells.sh BUILD_DIR UNIT...
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
source "$root/scripts/unit_params.sh"
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
export TMPDIR=/tmp
cores=${NUM_CORES:-1}
results=results/asap7/ptr
reports=reports/asap7/ptr

for unit in "$@"; do
  source_file="$root/rtl/$unit.v"
  [ -f "$source_file" ] || { echo "cells: no unit $unit"; exit 1; }

  params=$(unit_params "$source_file")
  run="$build/$unit"
  mkdir -p "$run"
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    DESIGN_NAME="$unit" VERILOG_TOP_PARAMS="$params" NUM_CORES="$cores")

  # Synthesize the unit flattened, as the layout does
  echo "cells: $unit flattened with ${params:-default sizes}in $run ($(date +%H:%M))"
  if ! (cd "$run" && "${flow[@]}" synth >flat.log 2>&1); then
    echo "cells: $unit failed, last lines of $run/flat.log:"
    tail -20 "$run/flat.log"
    exit 1
  fi

  # List the submodules that the unit instantiates
  python3 "$root/syn/cells_report.py" submodules \
    "$run/$results/base/1_1_yosys_canonicalize.rtlil" "$unit" >"$run/submodules.txt"
  echo "cells: $unit keeps $(wc -l <"$run/submodules.txt") submodules ($(date +%H:%M))"

  # Synthesize it again with those submodules kept
  if ! (cd "$run" && "${flow[@]}" FLOW_VARIANT=hier PTR_KEEP_MODULES_FILE="$run/submodules.txt" \
    synth >hier.log 2>&1); then
    echo "cells: $unit with submodules failed, last lines of $run/hier.log:"
    tail -20 "$run/hier.log"
    exit 1
  fi

  # Time the flattened netlist at the slow corner
  value() {
    (cd "$run" && "${flow[@]}" CORNER=WC "print-$1" 2>/dev/null | grep "^$1:" | sed "s/^$1: //")
  }
  libs=$(value LIB_FILES)
  lefs="$(value TECH_LEF) $(value SC_LEF) $(value ADDITIONAL_LEFS)"
  if ! (cd "$run" && TOP="$unit" LEFS="$lefs" LIBS="$libs" NETLIST="$results/base/1_2_yosys.v" \
    SDC="$root/syn/constraint.sdc" openroad -threads "$cores" -no_splash -exit "$root/syn/timing.tcl" \
    >timing.log 2>&1); then
    echo "cells: timing of $unit failed, last lines of $run/timing.log:"
    tail -20 "$run/timing.log"
    exit 1
  fi
  echo "cells: $unit finished ($(date +%H:%M))"
done

# Print a table per unit
for unit in "$@"; do
  run="$build/$unit"
  python3 "$root/syn/cells_report.py" table "$unit" \
    "$run/$reports/base/synth_stat.txt" "$run/$reports/hier/synth_stat.txt" "$run/submodules.txt"

  # Give the worst setup slack after pre-placement buffering
  slack=$(sed -n '/== worst slack per path group/,$p' "$run/timing.log" | awk '/^worst slack max/ { print $4; exit }')
  tns=$(sed -n '/== worst slack per path group/,$p' "$run/timing.log" | awk '/^tns max/ { print $3; exit }')
  [ -n "$slack" ] && [ -n "$tns" ] || { echo "cells: no slack in $run/timing.log"; exit 1; }
  echo "$unit: worst setup slack at WC before placement $slack ps, TNS $tns ps"
done

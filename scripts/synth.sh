#!/usr/bin/env bash
# Synthesize ptr_top with the OpenROAD flow and time the netlist at the slow corner
#
# Usage: scripts/synth.sh BUILD_DIR [VERILOG_TOP_PARAMS]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$1
params=${2:-}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
export TMPDIR=/tmp
mkdir -p "$build"
cd "$build"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" NUM_CORES="$(nproc)")

# Keep the eight units as modules, to count cells per unit
flow+=(PTR_KEEP_UNITS=1)
if [ -n "$params" ]; then
  flow+=(VERILOG_TOP_PARAMS="$params")
fi

# Remove the netlist and reports of an earlier synthesis
# The flow's make tracks the RTL but neither the parameters nor
# syn/config.mk, so it would keep a netlist of other sizes and time it again.
"${flow[@]}" clean_synth >synth.log 2>&1 || { echo "synth: could not clear $build, see $build/synth.log"; exit 1; }

# Synthesize
echo "synth: yosys through the flow in $build"
status=0
"${flow[@]}" synth >>synth.log 2>&1 || status=$?
grep -E "^(Log|1_)|Error|ERROR" synth.log || true
[ "$status" -eq 0 ] || { echo "synth: the flow failed, see $build/synth.log"; exit 1; }
netlist=results/asap7/ptr/base/1_2_yosys.v
[ -s "$netlist" ] || { echo "synth: no netlist at $netlist"; exit 1; }

# Time data paths at the slow corner
echo "synth: static timing at the WC corner"
value() {
  "${flow[@]}" CORNER=WC "print-$1" 2>/dev/null | grep "^$1:" | sed "s/^$1: //"
}
libs=$(value LIB_FILES)
lefs="$(value TECH_LEF) $(value SC_LEF) $(value ADDITIONAL_LEFS)"
TOP=ptr_top LEFS="$lefs" LIBS="$libs" NETLIST="$netlist" SDC="$root/syn/constraint.sdc" \
  openroad -no_splash -exit "$root/syn/timing.tcl" >timing.log 2>&1 || { tail -20 timing.log; exit 1; }

python3 "$root/syn/report.py" reports/asap7/ptr/base/synth_stat.txt timing.log

#!/usr/bin/env bash
# Yosys elaboration check of the whole design
#
# Usage: scripts/elab.sh TOP "FILE_LISTS" LOG
set -euo pipefail

top=$1
lists=$2
log=$3

sources=""
for list in $lists; do
  sources+=" -f $list"
done

# Name every macro model as a black box
blackboxes=""
for model in "$(dirname "$0")"/../dv/macros/*.v; do
  blackboxes+=" --blackboxed-module $(basename "$model" .v)"
done

mkdir -p "$(dirname "$log")"
export TMPDIR=/tmp

# Read macros as black boxes, as synthesis does
echo "elab: reading $lists with top $top, log in $log"
status=0
yosys -Q -l "$log" -p "
  read_slang --top $top $sources $blackboxes
  hierarchy -check -top $top
  proc
  flatten
  check
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
" >/dev/null || status=$?

# Show what failed
if [ "$status" -ne 0 ]; then
  grep -E -A 8 '^(ERROR|Warning|error)' "$log" | head -80
  echo "elab: $top failed"
  exit "$status"
fi
grep -E "Found and reported|Number of cells" "$log" | tail -2 || true
echo "elab: $top has no latch, combinational loop, undriven or multiply driven net"

#!/usr/bin/env bash
# Equivalence proofs of surviving RTL mutants
#
# Usage: scripts/eqy.sh [BUILD_DIR] [CONFIG ...]
#
# Runs every formal/eqy/*.eqy, or the named ones. A configuration named
# mID_*.eqy proves row ID of dv/mutants.tsv, and a line "# control N" in it
# names a killed row in the same scope, which is run under the same setup
# and must fail. The script fails unless every proof passes and every
# control fails.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-$root/build/eqy}")
shift || true
# Run a fixed number of partitions at once, so that the work per proof and
# its strategy time-outs mean the same on any host
limit=${EQY_TIMEOUT:-1800}
jobs=${EQY_JOBS:-2}
export TMPDIR=/tmp

command -v eqy >/dev/null || { echo "eqy: eqy is not installed"; exit 1; }
command -v yosys-abc >/dev/null || { echo "eqy: yosys-abc is not installed"; exit 1; }

# Pick the configurations
configs=()
if [ "$#" -gt 0 ]; then
  for name in "$@"; do
    configs+=("$root/formal/eqy/${name%.eqy}.eqy")
  done
else
  configs=("$root"/formal/eqy/*.eqy)
fi
[ -e "${configs[0]}" ] || { echo "eqy: no .eqy file in formal/eqy/"; exit 1; }

# Stage one mutant and run eqy on it, printing the eqy verdict
prove() {
  local config=$1 id=$2 run=$3
  rm -rf "$run"
  mkdir -p "$run/macros"
  if ! python3 "$root/formal/eqy/mutate.py" "$id" "$run" >"$run.log" 2>&1; then
    echo NOT-STAGED
    return 0
  fi
  cp "$root"/dv/macros/*.v "$run/macros/"
  cp "$root"/formal/eqy/*.v "$run/" 2>/dev/null || true

  local rc=0
  # Hold one slot of the make jobserver for each partition eqy runs at once
  (cd "$run" && python3 "$root/dv/common/jobs.py" run --slots "$jobs" \
    timeout --kill-after=10 "$limit" eqy -j "$jobs" -d work "$config") >>"$run.log" 2>&1 || rc=$?
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    echo TIMEOUT
  elif [ -f "$run/work/PASS" ]; then
    echo PASS
  elif [ -f "$run/work/FAIL" ]; then
    echo FAIL
  else
    echo ERROR
  fi
}

# Name the strategies of a configuration with their engines and depths
describe() {
  awk '
    /^\[strategy / { name = $2; sub(/\]/, "", name); order[++count] = name; next }
    /^\[/ { name = "" }
    name != "" && $1 == "use" { use[name] = $2 }
    name != "" && $1 == "depth" { depth[name] = $2 }
    name != "" && $1 == "engine" { $1 = ""; engine[name] = substr($0, 2) }
    END {
      for (i = 1; i <= count; i++) {
        n = order[i]
        text = n " (" use[n]
        if (engine[n] != "") text = text ", " engine[n]
        if (depth[n] != "" && engine[n] !~ /^abc pdr/) text = text ", depth " depth[n]
        printf "%s%s)", (i > 1 ? ", then " : ""), text
      }
    }' "$1"
}

# Count the partitions each strategy proved
tally() {
  local log=$1 config=$2 text="" name count
  for name in $(awk '/^\[strategy / { sub(/\]/, "", $2); print $2 }' "$config"); do
    count=$(grep -c "Proved equivalence of partition .* using strategy '$name'" "$log" || true)
    text+="${text:+, }$count by $name"
  done
  echo "$text"
}

mkdir -p "$build"
status=0
for config in "${configs[@]}"; do
  [ -f "$config" ] || { echo "eqy: $config not found"; status=1; continue; }
  name=$(basename "$config" .eqy)
  id=${name#m}
  id=${id%%_*}
  control=$(awk '$1 == "#" && $2 == "control" { print $3; exit }' "$config")
  row=$(awk -F'\t' -v id="$id" '$1 == id { print $4; exit }' "$root/dv/mutants.tsv")
  [ -n "$row" ] || { echo "eqy: $name names mutant $id, which is not in dv/mutants.tsv"; status=1; continue; }

  # Prove the mutant equivalent
  echo "eqy: $name, mutant $id in $row, $(describe "$config")"
  start=$SECONDS
  result=$(prove "$config" "$id" "$build/$name")
  elapsed=$((SECONDS - start))
  echo "eqy: $name mutant $id $result in ${elapsed} s, partitions $(tally "$build/$name.log" "$config")"
  if [ "$result" != PASS ]; then
    grep -E "Failed to prove|ERROR|rror:" "$build/$name.log" | head -20 || true
    echo "eqy: see $build/$name.log"
    status=1
  fi

  # Check that the same setup tells a killed mutant apart
  if [ -z "$control" ]; then
    echo "eqy: $name has no control mutant, so the setup is not shown to detect a difference"
    continue
  fi
  start=$SECONDS
  result=$(prove "$config" "$control" "$build/${name}_control")
  elapsed=$((SECONDS - start))
  # Count partitions with a counterexample, since an unknown result shows nothing
  traces=$( (grep -lx "FAIL" "$build/${name}_control"/work/strategies/*/*/status 2>/dev/null || true) | wc -l)
  if [ "$result" = FAIL ] && [ "$traces" -gt 0 ]; then
    echo "eqy: $name control mutant $control told apart in ${elapsed} s, counterexample partitions: $traces"
  else
    echo "eqy: $name control mutant $control gave $result in ${elapsed} s, but it must fail"
    echo "eqy: see $build/${name}_control.log"
    status=1
  fi
done

if [ "$status" -ne 0 ]; then
  echo "eqy: failed"
else
  echo "eqy: every mutant proved equivalent"
fi
exit "$status"

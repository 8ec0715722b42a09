#!/usr/bin/env bash
# Model-check the Murphi protocol models with Rumur
#
# Usage: scripts/model.sh BUILD_DIR MODEL...
set -euo pipefail

build=$1
shift
mkdir -p "$build"
command -v rumur >/dev/null || { echo "model: rumur is not installed (apt-get install rumur)"; exit 1; }

status=0
for model in "$@"; do
  name=$(basename "$model" .m)
  echo "model: $name"
  rumur --output "$build/$name.c" "$model"
  gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  # Cut the run at five minutes; a run that does not finish is a failure
  if ! timeout 300 "$build/$name" >"$build/$name.log" 2>&1; then
    echo "model: $name failed or timed out, see $build/$name.log"
    status=1
    continue
  fi
  if grep -q "No error found" "$build/$name.log"; then
    grep -E "states, .* rules fired" "$build/$name.log" | tail -1
    echo "model: $name passed"
  else
    echo "model: $name did not report a clean result, see $build/$name.log"
    status=1
  fi
done
exit "$status"

#!/usr/bin/env bash
# Verilator and slang lint of one build
#
# Usage: scripts/lint.sh TOP "FILE_LISTS" [-GNAME=VALUE ...]
#        scripts/lint.sh --reject TOP "FILE_LISTS" -GNAME=VALUE ...
#
# With --reject the build has an unsupported size, and both tools must stop
# at the size check of ptr_top.
set -euo pipefail

reject=0
if [ "${1:-}" = "--reject" ]; then
  reject=1
  shift
fi
top=$1
lists=$2
shift 2

sources=()
for list in $lists; do
  sources+=(-f "$list")
done

# Expect each tool to name the missing size-check module
if [ "$reject" -eq 1 ]; then
  for tool in verilator slang; do
    command -v "$tool" >/dev/null || { echo "lint: $tool is not installed"; exit 1; }
  done
  echo "lint: unsupported size $*, expecting both tools to stop"
  rc=0
  output=$(verilator --lint-only -Wall --top-module "$top" "${sources[@]}" "$@" 2>&1) || rc=$?
  if [ "$rc" -eq 0 ] || ! grep -q "ptr_unsupported_size" <<<"$output"; then
    echo "$output" | head -20
    echo "lint: verilator did not stop at the size check"
    exit 1
  fi
  rc=0
  output=$(slang --quiet -Werror --top "$top" "${sources[@]}" "$@" 2>&1) || rc=$?
  if [ "$rc" -eq 0 ] || ! grep -q "ptr_unsupported_size" <<<"$output"; then
    echo "$output" | head -20
    echo "lint: slang did not stop at the size check"
    exit 1
  fi
  echo "lint: $top refuses $*"
  exit 0
fi

# Lint with Verilator, which fails on any warning under -Wall
echo "lint: verilator -Wall, top $top $*"
verilator --lint-only -Wall --top-module "$top" "${sources[@]}" "$@"

# Lint with slang, turning warnings into errors
echo "lint: slang, top $top $*"
slang --quiet -Werror --top "$top" "${sources[@]}" "$@"

echo "lint: $top clean"

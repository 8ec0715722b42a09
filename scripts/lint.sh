#!/usr/bin/env bash
# Verilator and slang lint of one build
#
# Usage: scripts/lint.sh TOP "FILE_LISTS" [-GNAME=VALUE ...]
set -euo pipefail

top=$1
lists=$2
shift 2

sources=()
for list in $lists; do
  sources+=(-f "$list")
done

# Lint with Verilator, which fails on any warning under -Wall
echo "lint: verilator -Wall, top $top $*"
verilator --lint-only -Wall --top-module "$top" "${sources[@]}" "$@"

# Lint with slang, turning warnings into errors
echo "lint: slang, top $top $*"
slang --quiet -Werror --top "$top" "${sources[@]}" "$@"

echo "lint: $top clean"

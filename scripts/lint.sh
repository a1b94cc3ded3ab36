#!/usr/bin/env bash
# Lint one build with Verilator and slang
set -euo pipefail

list=$1
top=$2
checkers=$3
shift 3

# Every remaining argument is a define or parameter for both tools
if [[ -z "$checkers" ]]; then
  echo "lint: $top from $list $*"
  verilator --lint-only --quiet -Wall scripts/lint_waivers.vlt --top-module "$top" -f "$list" "$@"
  slang --quiet -Wextra -Werror --top "$top" -f "$list" "$@"
  echo "lint: $top clean in $SECONDS s"
  exit 0
fi

# Bound checkers read reset inside disable iff, which Verilator calls a
# synchronous use of an asynchronous reset, so that warning is off here only.
echo "lint: $top with checkers from $checkers"
verilator --lint-only --quiet -Wall -Wno-SYNCASYNCNET scripts/lint_waivers.vlt --top-module "$top" \
  -f "$list" -f "$checkers" "$@"
slang --quiet -Wextra -Werror --top "$top" -f "$list" -f "$checkers" "$@"
echo "lint: $top with checkers clean in $SECONDS s"

#!/usr/bin/env bash
# Elaborate one build in Yosys and reject latches, loops and bad drivers
set -euo pipefail

list=$1
top=$2
log=$3
shift 3

# Remaining arguments are read_slang defines and parameters, or Liberty files
slang_arguments=()
liberty_commands=""
for argument in "$@"; do
  if [[ $argument == *.lib ]]; then
    [[ -f $argument ]] || { echo "elab: missing Liberty file $argument" >&2; exit 1; }
    liberty_commands+="read_liberty -lib $argument; "
  else
    slang_arguments+=("$argument")
  fi
done

echo "elab: $top from $list ${slang_arguments[*]}"
mkdir -p "$(dirname "$log")"
if ! yosys -q -l "$log" -p "
  ${liberty_commands}
  read_slang -f $list --top $top ${slang_arguments[*]}
  hierarchy -check -top $top
  proc
  opt_expr -mux_undef
  write_rtlil ${log%.log}.rtlil
  flatten
  opt_clean
  select -assert-none t:\$dlatch* t:\$adlatch t:\$_DLATCH*
  check -assert -noinit
"; then
  grep -E "Warning|ERROR|error" "$log" | head -n 30 >&2
  echo "elab: $top failed, log in $log" >&2
  exit 1
fi

# The reader drives an unassigned variable bit with x, so any x driver fails.
# The don't-care inputs of the multiplexers that proc builds for an if chain
# without a final else are removed by opt_expr -mux_undef before this check.
# An asynchronous memory read port has an unused clock of x, which is fine.
if grep -nE "^ +connect .* [0-9]+'[01z]*x" "${log%.log}.rtlil" | grep -vE 'connect .CLK 1.x$'; then
  echo "elab: $top has undriven bits (or an explicit x) driving the wires above" >&2
  exit 1
fi
echo "elab: $top clean in $SECONDS s, log in $log"

#!/usr/bin/env bash
# Runs one simulation in the team simulator (poppy) and maps its end to an exit code
#
#   sim.sh --files LIST --top TOP --dir DIR --seed N [--random-init MODULE].. [--cache DIR] [--gate]
#          [-- PLUSARGS..]
#
# --gate runs a gate netlist with the cells' timing paths and checks off.
#
# Exit 0: the run ended without error. 1: an error, a failed assertion, $fatal
# or $stop. 2: the design or testbench did not compile.
set -euo pipefail

files=""
top=""
dir=""
seed=""
cache=""
gate=0
random_init=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --files) files="$2"; shift 2 ;;
    --top) top="$2"; shift 2 ;;
    --dir) dir="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --cache) cache="$2"; shift 2 ;;
    --gate) gate=1; shift ;;
    --random-init) random_init+=("$2"); shift 2 ;;
    --) shift; break ;;
    *) echo "sim.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
if [[ -z "$files" || -z "$top" || -z "$dir" || -z "$seed" ]]; then
  echo "sim.sh: --files, --top, --dir and --seed are required" >&2
  exit 2
fi

# A broken design can fail an assertion every cycle, so the run ends at the 50th error
# to keep the log small; the exit stays 1.
options=(sim -f "$files" --top "$top" --seed "$seed" --timescale 1ns/1ps --status "$dir/sim.status" --status-ended
  --stop-after-errors 50)

# One build thread. Poppy's default of one a core nearly doubles the processor time of a
# short test, two cost a fifth more than one, and neither gains wall time when the tests
# run in parallel.
options+=(--build-threads 1)

if [[ -n "$cache" ]]; then
  options+=(--cache "$cache")
fi
if [[ $gate -eq 1 ]]; then
  options+=(-nospecify)
fi

# Two-state random start of the named modules, drawn from the test's seed
if [[ ${#random_init[@]} -gt 0 ]]; then
  options+=("--two-state=random:$seed")
  for module in "${random_init[@]}"; do
    options+=(--two-state-module "$module")
  done
fi

rm -f "$dir/sim.status"
set +e
poppy "${options[@]}" "$@"
status=$?
set -e

if [[ -f "$dir/sim.status" ]] && [[ "$(head -n 1 "$dir/sim.status")" == refused* ]]; then
  exit 2
fi
if [[ $status -ne 0 ]]; then
  exit 1
fi
if [[ ! -f "$dir/sim.status" ]]; then
  echo "sim.sh: the simulator wrote no status" >&2
  exit 1
fi
exit 0

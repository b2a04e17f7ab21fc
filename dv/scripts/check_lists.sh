#!/usr/bin/env bash
# Checks the simulation and synthesis file lists against the sources in rtl/
#
# The lists come in pairs, a simulation list and its synthesis list, one pair a
# top (rtl/hdq.f and rtl/hdq_syn.f when none is given). Every rtl/*.sv is in
# some simulation list, the package comes first, and each synthesis list is the
# same as its simulation list but for the macro version of the RAM wrapper.
set -uo pipefail

if [[ $# -eq 0 ]]; then
  set -- rtl/hdq.f rtl/hdq_syn.f
fi
if (( $# % 2 != 0 )); then
  echo "check_lists.sh: give the lists in pairs, simulation list then synthesis list"
  exit 1
fi
ram=rtl/hdq_ram_sp.sv
macro_ram=rtl/asap7/hdq_ram_sp.sv
status=0
sim_lists=()

sources() {
  sed -e 's#//.*##' -e 's/#.*//' "$1" | tr -s ' \t' '\n' | grep -v '^$' || true
}

while [[ $# -gt 0 ]]; do
  sim_list=$1
  syn_list=$2
  shift 2
  sim_lists+=("$sim_list")
  for list in "$sim_list" "$syn_list"; do
    if [[ ! -f "$list" ]]; then
      echo "$list not found"
      exit 1
    fi
    while read -r file; do
      case "$file" in
        [+-]*) ;;
        *) [[ -f "$file" ]] || { echo "$list: $file not found"; status=1; } ;;
      esac
    done < <(sources "$list")
    if [[ -f rtl/hdq_pkg.sv ]] && [[ "$(sources "$list" | grep -v '^[+-]' | head -n 1)" != rtl/hdq_pkg.sv ]]; then
      echo "$list: rtl/hdq_pkg.sv must come first"
      status=1
    fi
  done

  if sources "$syn_list" | grep -qxF "$ram"; then
    echo "$syn_list: lists $ram, which synthesis takes from $macro_ram"
    status=1
  fi
  if ! diff <(sources "$sim_list") <(sources "$syn_list" | sed "s#^$macro_ram\$#$ram#") > /dev/null; then
    echo "$syn_list differs from $sim_list by more than the RAM wrapper:"
    diff <(sources "$sim_list") <(sources "$syn_list" | sed "s#^$macro_ram\$#$ram#") || true
    status=1
  fi
done

for file in rtl/*.sv; do
  listed=0
  for list in "${sim_lists[@]}"; do
    sources "$list" | grep -qxF "$file" && listed=1
  done
  (( listed )) || { echo "${sim_lists[*]}: $file is in none of them"; status=1; }
done

exit $status

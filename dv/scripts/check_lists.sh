#!/usr/bin/env bash
# Checks the simulation and synthesis file lists against the sources in rtl/
#
# Every rtl/*.sv is in the simulation list, the package comes first, and the
# synthesis list is the same but for the macro version of the RAM wrapper.
set -uo pipefail

sim_list=${1:-rtl/hdq.f}
syn_list=${2:-rtl/hdq_syn.f}
ram=rtl/hdq_ram_sp.sv
macro_ram=rtl/asap7/hdq_ram_sp.sv
status=0

sources() {
  sed -e 's#//.*##' -e 's/#.*//' "$1" | tr -s ' \t' '\n' | grep -v '^$' || true
}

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

for file in rtl/*.sv; do
  sources "$sim_list" | grep -qxF "$file" || { echo "$sim_list: $file is missing"; status=1; }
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

exit $status

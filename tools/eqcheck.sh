#!/usr/bin/env bash
# Proves a gate netlist equal to the RTL with eqcheck
#
#   eqcheck.sh --top TOP --list RTL.f --netlist NET.v --stages DIR --out DIR --libs "LIB.."
#              [--params "NAME=VALUE.."] [--reset NAME=LEVEL] [--budget SECONDS]
#              [--open-values free|dont_care]
#
# The reference is written by gatesyn ref from the RTL, the stages of the
# synthesis run guide the search, and the macros are compared at their pins.
# Exit 0 only on a proof.
set -euo pipefail

top=""
list=""
netlist=""
stages=""
out=""
libs=""
params=""
reset="rst_n=0"
budget=3600
open_mode=free
while [[ $# -gt 0 ]]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --list) list="$2"; shift 2 ;;
    --netlist) netlist="$2"; shift 2 ;;
    --stages) stages="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --libs) libs="$2"; shift 2 ;;
    --params) params="$2"; shift 2 ;;
    --reset) reset="$2"; shift 2 ;;
    --budget) budget="$2"; shift 2 ;;
    --open-values) open_mode="$2"; shift 2 ;;
    *) echo "eqcheck.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
for name in top list netlist stages out libs; do
  if [[ -z "${!name}" ]]; then
    echo "eqcheck.sh: --$name is required" >&2
    exit 2
  fi
done
if [[ "$open_mode" != free && "$open_mode" != dont_care ]]; then
  echo "eqcheck.sh: --open-values takes free or dont_care, not $open_mode" >&2
  exit 2
fi
for path in "$list" "$netlist" "$stages"; do
  [[ -e "$path" ]] || { echo "eqcheck.sh: $path not found" >&2; exit 2; }
done

# eqcheck refuses paths through symbolic links and inputs in its own folder
list=$(realpath "$list")
netlist=$(realpath "$netlist")
stages=$(realpath "$stages")
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

ref_options=()
for assignment in $params; do
  ref_options+=(-G "$assignment")
done
lib_yaml=""
for lib in $libs; do
  ref_options+=(--lib "$lib")
  lib_yaml+="${lib_yaml:+, }'$lib'"
done

gatesyn ref --top "$top" "${ref_options[@]}" --ignore-assertions \
  --findings "$out/in/ref.found" -o "$out/in/ref.v" -f "$list" > "$out/ref.log" 2>&1 \
  || { cat "$out/ref.log"; echo "eqcheck.sh: the reference could not be written" >&2; exit 1; }

# Values that the RTL leaves open (x, undriven nets, full_case and
# parallel_case) are printed for a reader to judge. By default they stay free,
# so the proof fails if reset can lead to one of them reaching a compared
# point. --open-values dont_care lets any value pass there instead.
open_values=$(grep -E '^(x|undriven|full_case|parallel_case) ' "$out/in/ref.found" || true)
if [[ -n "$open_values" ]]; then
  if [[ "$open_mode" == free ]]; then
    echo "eqcheck.sh: the RTL leaves these values open, and the proof must hold whatever they are:"
  else
    echo "eqcheck.sh: the RTL leaves these values open, taken as don't-care:"
  fi
  echo "$open_values" | sed 's/^/  /'
fi

# The control rule is off because it cannot pair the reset synchronizer, whose
# output drives the asynchronous clears, in this release. Glitches on the reset
# tree are then not looked for. The reset is held for four clocks, two more
# than the synchronizer needs.
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_yaml]
mode: replace
golden_x: $open_mode
coarse_cells: true
clock: ['clk']
reset: {${reset%%=*}: ${reset#*=}}
reset_cycles: 4
control_rule: off
hints: ['in/stages']
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
JOB

cd "$out"
set +e
eqcheck --config job.yaml > run.log 2>&1
status=$?
set -e
grep -h 'Verdict' run.log || tail -n 20 run.log
if [[ $status -ne 0 ]]; then
  grep -h 'diagnosis' run.log | head -n 10 || true
  echo "FAIL equivalence of $netlist (exit $status, $out)"
  exit 1
fi
echo "PASS equivalence of $netlist (golden_x: $open_mode)"

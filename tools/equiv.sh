#!/usr/bin/env bash
# usage: equiv.sh NETLIST OUT
# The block is described by the SYNTH_* settings of synth.tcl, the same as for its synthesis;
# EQUIV_BUDGET_S and EQUIV_THREADS set the proof's budget.
set -euo pipefail

netlist=$1
out=$2
top=${SYNTH_TOP:?no top module}
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-3}
read -r -a libs <<<"${SYNTH_LIBS:?no liberty files} ${SYNTH_MACRO_LIBS:-}"
read -r -a params <<<"${SYNTH_PARAMS:-}"

[[ -f $netlist ]] || { echo "equiv: $top: no netlist at $netlist"; exit 1; }

# the checker refuses links and inputs in its own folder, so it runs in the real folder
# with every input one folder below
mkdir -p "$out"
out=$(realpath "$out")
rm -rf "$out/in" "$out/synth"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v"

# reference
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
param_args=()
for param in "${params[@]}"; do
  param_args+=(-G "$param")
done
gatesyn ref --top "$top" "${lib_args[@]}" "${param_args[@]}" -o "$out/in/ref.v" \
  --findings "$out/in/findings.txt" -F "$SYNTH_FILES" > "$out/ref.log" 2>&1 ||
  { tail -20 "$out/ref.log"; echo "equiv: $top: reference not written"; exit 1; }
if grep -Eq '^stop\b' "$out/in/findings.txt"; then
  echo "equiv: $top: reference stopped"
  exit 1
fi

# The stages of a synthesis guide the search. Synthesis is repeatable, so the same settings as
# the layout flow give the netlist that was placed, and the stages describe it.
SYNTH_OUT="$out/synth" SYNTH_STAGES="$out/in/stages" SYNTH_SLACK_CHECK=0 \
  SYNTH_THREADS="$threads" gatesyn "$(dirname "$0")/synth.tcl" > "$out/stages.log" 2>&1 ||
  { tail -20 "$out/stages.log"; echo "equiv: $top: synthesis for the stages failed"; exit 1; }
layout_input=$(dirname "$netlist")/1_2_yosys.v
if [[ -f $layout_input ]]; then
  if cmp -s "$layout_input" "$out/synth/$top.v"; then
    echo "equiv: $top: stages from a synthesis equal to the layout's input"
  else
    echo "equiv: $top: stages from a synthesis that differs from the layout's input"
  fi
fi

# Values that the rtl leaves open (x, undriven) are taken as don't care, and each is listed
# here, so that a pass under this relaxation is visible in the log.
golden_x=free
open_values='^(x|z|undriven|full_case|parallel_case)\b'
if grep -Eq "$open_values" "$out/in/findings.txt"; then
  golden_x=dont_care
  echo "equiv: $top: reference leaves values open, golden_x dont_care:"
  grep -E "$open_values" "$out/in/findings.txt" | sed 's/^/  /'
fi

# Physical cells of the layout (taps, fillers, decaps) carry no logic and have no Liberty
# function, so they are dropped from the netlist.
physical=$(grep -oE '\b(TAPCELL|FILLER|FILLERxp5|DECAP)[A-Za-z0-9_]*ASAP7_75t_[RLS]\b' \
  "$out/in/net.v" | sort -u | sed "s/.*/'&'/" | paste -sd, - || true)

lib_list=$(printf "'%s', " "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${lib_list%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/stages']"
  [[ -n $physical ]] && echo "ignored_cells: [$physical]"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > "$out/job.yaml"

start=$(date +%s)
status=0
(cd "$out" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
seconds=$(($(date +%s) - start))
grep -E 'Verdict' "$out/run.log" | tail -1 || true

case $status in
  0) echo "equiv: $top: equivalent in $seconds s" ;;
  1) echo "equiv: $top: NOT equivalent ($seconds s), see $out/run.log" ;;
  2) echo "equiv: $top: no answer within the budget ($seconds s), counted as a failure" ;;
  *) echo "equiv: $top: eqcheck exit $status ($seconds s), counted as a failure" ;;
esac
exit $((status == 0 ? 0 : 1))

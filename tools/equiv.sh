#!/usr/bin/env bash
# usage: equiv.sh TOP NETLIST FILE_LIST OUT [NAME=VALUE ..]
# settings from the environment: EQUIV_LIBS (standard cells, then macros), EQUIV_SDC,
# EQUIV_HINTS (a stages folder of the synthesis that made NETLIST, else one is built here),
# EQUIV_BUDGET_S, EQUIV_THREADS
set -euo pipefail

top=$1
netlist=$2
file_list=$3
out=$4
shift 4
params=("$@")

budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-3}
read -r -a libs <<<"${EQUIV_LIBS:?no liberty files}"

[[ -f $netlist ]] || { echo "equiv: $top: no netlist at $netlist"; exit 1; }

# the checker refuses links and inputs in its own folder, so it runs in the real folder
# with every input one folder below
mkdir -p "$out"
out=$(realpath "$out")
rm -rf "$out/in"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
param_args=()
for param in "${params[@]}"; do
  param_args+=(-G "$param")
done

# reference
gatesyn ref --top "$top" "${lib_args[@]}" "${param_args[@]}" -o "$out/in/ref.v" \
  --findings "$out/in/findings.txt" -F "$file_list" > "$out/ref.log" 2>&1 ||
  { tail -20 "$out/ref.log"; echo "equiv: $top: reference not written"; exit 1; }

# hints
if [[ -n ${EQUIV_HINTS:-} ]]; then
  [[ -d $EQUIV_HINTS ]] || { echo "equiv: $top: no hints folder $EQUIV_HINTS"; exit 1; }
  cp -r "$EQUIV_HINTS" "$out/in/stages"
else
  sdc_args=()
  [[ -n ${EQUIV_SDC:-} ]] && sdc_args=(--sdc "$EQUIV_SDC")
  gatesyn --top "$top" "${lib_args[@]}" "${sdc_args[@]}" "${param_args[@]}" --same-polarity \
    --threads "$threads" --stages "$out/in/stages" -o "$out/synth.v" -F "$file_list" \
    > "$out/stages.log" 2>&1 ||
    { tail -20 "$out/stages.log"; echo "equiv: $top: synthesis for hints failed"; exit 1; }
fi

# Values that the rtl leaves open (x, undriven) are taken as don't care, and each is listed
# here, so that a pass under this relaxation is visible in the log.
golden_x=free
if grep -Eq '^(x|z|undriven|full_case|parallel_case)\b' "$out/in/findings.txt"; then
  golden_x=dont_care
  echo "equiv: $top: reference leaves values open, golden_x dont_care:"
  grep -E '^(x|z|undriven|full_case|parallel_case)\b' "$out/in/findings.txt" | sed 's/^/  /'
fi
if grep -Eq '^stop\b' "$out/in/findings.txt"; then
  echo "equiv: $top: reference stopped"
  exit 1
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
tail -5 "$out/run.log"

case $status in
  0) echo "equiv: $top: equivalent in $seconds s" ;;
  1) echo "equiv: $top: NOT equivalent ($seconds s), see $out/run.log" ;;
  2) echo "equiv: $top: no answer within the budget ($seconds s), counted as a failure" ;;
  *) echo "equiv: $top: eqcheck exit $status ($seconds s), counted as a failure" ;;
esac
exit $((status == 0 ? 0 : 1))

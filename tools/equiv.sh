#!/usr/bin/env bash
# Proves one routed unit equal to its RTL with eqcheck.
# Usage: equiv.sh UNIT FILELIST STAGES_DIR NETLIST WORK_DIR LIB...
set -euo pipefail

unit=$1
filelist=$2
stages=$3
netlist=$4
work=$5
shift 5
libs=("$@")

for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "equivalence: $tool not found"; exit 5; }
done
[[ -s "$netlist" ]] || { echo "equivalence: no routed netlist $netlist"; exit 5; }
[[ -d "$stages" ]] || { echo "equivalence: no synthesis stages in $stages"; exit 5; }

# eqcheck refuses inputs in its working folder and paths through links, so the
# inputs are copied one folder below
work=$(realpath -m "$work")
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$unit" "${lib_args[@]}" --ignore-assertions \
  -o "$work/in/ref.v" --findings "$work/in/ref.found" -f "$filelist" > "$work/ref.log" 2>&1

# An x or undriven net in the RTL lets the netlist take any value there
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found"; then
  golden_x=dont_care
fi

cell_libs=()
for lib in "${libs[@]}"; do
  [[ "$(basename "$lib")" == fake* ]] || cell_libs+=("'$lib'")
done
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(IFS=,; echo "${cell_libs[*]}")]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQUIV_WALL_S:-1800}"
  echo "report_json: report.json"
  echo "log_file: eq.log"
} > "$work/job.yaml"

cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.out 2>&1 || status=$?
verdict=$(grep -o 'Verdict: [A-Z_ ]*' eqcheck.out | tail -1 || true)
echo "equivalence $unit exit $status ${verdict:-no verdict} (golden_x $golden_x)" | tee result.txt
exit $status

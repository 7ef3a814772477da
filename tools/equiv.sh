#!/usr/bin/env bash
# Proves one routed unit equal to its RTL with eqcheck.
# Usage: equiv.sh UNIT FILELIST STAGES_DIR NETLIST WORK_DIR LIB...
# With EQUIV_BLACKBOXES set the unit was laid out with those submodules cut
# out, and the proof takes two steps: the synthesized netlist with its black
# boxes against the RTL, then the routed netlist against the same netlist cut
# the same way (EQUIV_SYNTH_NETLIST, EQUIV_CUT_NETLIST).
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
cp -r "$stages" "$work/in/stages"

blackboxes=(${EQUIV_BLACKBOXES:-})
if [[ ${#blackboxes[@]} -gt 0 ]]; then
  cp "$EQUIV_SYNTH_NETLIST" "$work/in/net.v"
  cp "$EQUIV_CUT_NETLIST" "$work/in/cut.v"
  cp "$netlist" "$work/in/routed.v"
else
  cp "$netlist" "$work/in/net.v"
fi

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
for module in "${blackboxes[@]}"; do
  lib_args+=(--blackbox "$module")
done
gatesyn ref --top "$unit" "${lib_args[@]}" --ignore-assertions \
  -o "$work/in/ref.v" --findings "$work/in/ref.found" -f "$filelist" > "$work/ref.log" 2>&1

# An x or undriven net in the RTL lets the netlist take any value there
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found"; then
  golden_x=dont_care
fi

# Macros are compared at their pins, as cells of their libraries
cell_libs=()
for lib in "${libs[@]}"; do
  cell_libs+=("'$lib'")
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

# Second step: the routed netlist against the cut synthesized netlist, both
# of cells
if [[ ${#blackboxes[@]} -gt 0 ]]; then
  sed -e "s|in/ref.v', 'in/ref.v.boxes'|in/cut.v', 'in/ref.v.boxes'|" \
      -e "s|in/net.v', 'in/ref.v.boxes'|in/routed.v', 'in/ref.v.boxes'|" \
      -e "/^coarse_cells:/d" -e "/^hints:/d" -e "s|^golden_x:.*|golden_x: free|" \
      -e "s|: report\.json|: report_cut.json|" -e "s|: eq\.log|: eq_cut.log|" \
      "$work/job.yaml" > "$work/job_cut.yaml"
fi

cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.out 2>&1 || status=$?
verdict=$(grep -o 'Verdict: [A-Z_ ]*' eqcheck.out | tail -1 || true)
details="${verdict:-no verdict} (golden_x $golden_x)"
if [[ ${#blackboxes[@]} -gt 0 && $status -eq 0 ]]; then
  eqcheck --config job_cut.yaml > eqcheck_cut.out 2>&1 || status=$?
  verdict=$(grep -o 'Verdict: [A-Z_ ]*' eqcheck_cut.out | tail -1 || true)
  details="$details; routed against the cut netlist: ${verdict:-no verdict}"
fi
echo "equivalence $unit exit $status $details" | tee result.txt

# One neutral word for the layout report: proved, or not_proved
if [[ $status -eq 0 && $details == *"Verdict: EQUIVALENT"* ]]; then
  echo proved > status.txt
else
  echo not_proved > status.txt
fi
exit $status

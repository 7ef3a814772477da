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
here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)

for tool in gatesyn eqcheck python3; do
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
cp "$netlist" "$work/in/net.v"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$unit" "${lib_args[@]}" --ignore-assertions \
  -o "$work/in/ref.v" --findings "$work/in/ref.found" -f "$filelist" > "$work/ref.log" 2>&1

# Macros are compared at their pins, as cells of their libraries
cell_libs=()
for lib in "${libs[@]}"; do
  cell_libs+=("'$lib'")
done

# job NAME REGISTERS GOLDEN_X: one job file, registers paired or free
job() {
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    echo "liberty_files: [$(IFS=,; echo "${cell_libs[*]}")]"
    if [[ $2 == paired ]]; then
      # The PDK's flip-flops have only an inverted output, and the routed
      # clock runs through the tree's buffers
      echo "registers: paired"
      echo "polarity: either"
      echo "controls: plain"
    else
      echo "mode: replace"
    fi
    echo "golden_x: $3"
    echo "coarse_cells: true"
    echo "clock: ['i_clk']"
    echo "hints: ['in/stages']"
    echo "threads: ${EQUIV_THREADS:-1}"
    echo "budget_wall_s: ${EQUIV_WALL_S:-1800}"
    echo "report_json: $1.json"
    echo "log_file: $1.log"
  } > "$work/$1.yaml"
}

# run NAME: exit status and verdict of one job
run() {
  local status=0
  eqcheck --config "$1.yaml" > "$1.out" 2>&1 || status=$?
  verdict=$(grep -o 'Verdict: [A-Z_-]*' "$1.out" | tail -1 || true)
  verdict=${verdict#Verdict: }
  echo "equivalence $unit $1: exit $status ${verdict:-no verdict}"
  return $status
}

has_x=0
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found"; then
  has_x=1
fi

# Registers paired one to one first. Where synthesis merged, dropped or tied
# registers, pairing stops with their list, and the unit is proved again with
# registers free. An x of the RTL needs free registers too, because only then
# may the netlist take any value there.
cd "$work"
golden_x=free
if [[ $has_x -eq 1 ]]; then
  golden_x=dont_care
fi
job paired paired free
job free free $golden_x
status=0
if python3 "$here/equiv_free.py" "$work" names; then
  steps=paired
  run paired || status=$?
else
  # A register with no flip-flop of its name stops the pairing, but only at the
  # end of its search, which had not ended after 15 minutes on the transmit
  # builder
  steps=names
  status=2
  echo "equivalence $unit paired: not run, some register has no flip-flop of its name"
fi
if { [[ $status -eq 2 ]] && { [[ $steps == names ]] || grep -q 'unmatched-registers' paired.out; }; } ||
  [[ $status -eq 1 && $has_x -eq 1 ]]; then
  steps="$steps free"
  status=0
  run free || status=$?
fi
verdict=$(grep -o 'Verdict: [A-Z_-]*' "${steps##* }.out" | tail -1 || true)

# Every register and x left free, with its reason
python3 "$here/equiv_free.py" "$work" $steps > free.txt || { echo "equivalence: free list not written"; status=5; }
cat free.txt

echo "equivalence $unit exit $status ${verdict:-no verdict} (steps: $steps)" | tee result.txt

# One neutral word for the layout report: proved, or not_proved
if [[ $status -eq 0 && ${verdict:-} == "Verdict: EQUIVALENT" ]]; then
  echo proved > status.txt
else
  echo not_proved > status.txt
fi
exit $status

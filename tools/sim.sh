#!/usr/bin/env bash
# Simulator hook: one test at one seed, assertions on.
# Usage: sim.sh TOP FILELIST SEED DPI_LIBRARY [PLUSARG...]; +RANDOM_START=MODULE adds a random start state
set -euo pipefail

top=$1
filelist=$2
seed=$3
dpi_library=$4
shift 4

command -v poppy > /dev/null || { echo "simulator not found on PATH"; exit 2; }

args=(sim -f "$filelist" --top "$top" --seed "$seed")
if [[ -n "$dpi_library" ]]; then
  args+=(-sv_lib "$dpi_library")
fi

# +RANDOM_START=MODULE starts every register of MODULE from a random value
plusargs=()
for arg in "$@"; do
  if [[ "$arg" == +RANDOM_START=* ]]; then
    args+=(--two-state="random:$seed" --two-state-module "${arg#+RANDOM_START=}")
  fi
  plusargs+=("$arg")
done
exec poppy "${args[@]}" "${plusargs[@]}"

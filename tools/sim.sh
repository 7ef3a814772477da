#!/usr/bin/env bash
# Simulator hook: one test at one seed, assertions on.
# Usage: sim.sh TOP FILELIST SEED DPI_LIBRARY [PLUSARG...]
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
exec poppy "${args[@]}" "$@"

#!/usr/bin/env bash
# Turns the synthesis log into build/synth/report.txt: cells, area and
# on-chip RAM, counted as the RAM macros alone. The flop arrays that the RAM
# wrappers build are listed beside it and, like every other flop, not counted.
# Usage: synth_report.sh SYNTH_LOG REPORT
set -euo pipefail

log=$1
report=$2

[[ -s "$log" ]] || { echo "synthesis log $log is missing"; exit 1; }

awk '
  /^cells [0-9]+$/ && !cells { cells = $2 }
  /^area [0-9.]+$/ && !area { area = $2 }
  /^registers [0-9]+$/ && !registers { registers = $2 }
  /^worst slack / && !slack_seen { slack = $3; slack_seen = 1 }
  # The layout estimate after repair, from the FLOW-040 note
  /\[FLOW-040\]/ {
    estimate_seen = 1
    if (match($0, /met with -?[0-9.]+ ps to spare/)) {
      split(substr($0, RSTART, RLENGTH), words, " ")
      estimate = words[3]
    } else if (match($0, /missed by [0-9.]+ ps/)) {
      split(substr($0, RSTART, RLENGTH), words, " ")
      estimate = -words[3]
    } else {
      estimate_unparsed = 1
    }
  }
  # Macro lines of the cell usage: count, area, name with DEPTHxWIDTH
  $3 ~ /^fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+$/ {
    split($3, parts, "_")
    split(parts[length(parts)], shape, "x")
    macro_bits += $1 * shape[1] * shape[2]
    macros[$3] += $1
  }
  # Flop arrays that the RAM wrappers build
  $2 ~ /\.g_flops\.mem_r:$/ && $NF != "" {
    for (i = 1; i <= NF; i++) if ($i == "bits,") flop_bits += $(i - 1)
    flop_arrays++
  }
  END {
    if (!cells || !area) { print "ERROR: no cell count or area in the synthesis log"; exit 1 }
    if (!macro_bits) { print "ERROR: no RAM macro in the cell usage of the synthesis log"; exit 1 }
    if (!estimate_seen || estimate_unparsed) { print "ERROR: no parsable layout estimate (FLOW-040) in the synthesis log"; exit 1 }
    printf "cells            %d\n", cells
    printf "registers        %d\n", registers
    printf "area_um2         %.1f\n", area
    printf "ideal_slack_ps   %s (ideal clock, fan-out wires, before repair)\n", slack_seen ? slack : "none"
    printf "estimate_slack_ps %s (layout estimate after repair)\n", estimate
    for (name in macros) printf "macro            %-24s %d\n", name, macros[name]
    printf "macro_ram_kb     %.2f\n", macro_bits / 8 / 1024
    printf "wrapper_flop_arrays %d (not counted as RAM)\n", flop_arrays
    printf "wrapper_flop_kb  %.2f (not counted as RAM)\n", flop_bits / 8 / 1024
    printf "on_chip_ram_kb   %.2f (RAM macros)\n", macro_bits / 8 / 1024
  }
' "$log" > "$report.tmp"
mv "$report.tmp" "$report"
cat "$report"

#!/usr/bin/env bash
# Applies one mutant in place and prints the line it was applied at.
# Usage: apply_mutant.sh FILE LINE OLD NEW
set -euo pipefail

file=$1 line=$2 old=$3 new=$4

# Edits above the row's line move it, so the nearest line holding exactly the
# old text is taken
at=$(OLD="$old" awk -v n="$line" '
  { text = $0; sub(/^[ ]+/, "", text); sub(/[ \r]+$/, "", text) }
  text == ENVIRON["OLD"] {
    distance = NR > n ? NR - n : n - NR
    if (best == "" || distance < best) { best = distance; at = NR }
  }
  END { if (best != "") print at }' "$file")
[[ -n "$at" ]] || exit 1

OLD="$old" NEW="$new" awk -v n="$at" '
  NR == n { match($0, /^[ ]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
  { print }' "$file" > "$file.mutant"
mv "$file.mutant" "$file"
echo "$at"

#!/usr/bin/env bash
# Layout results of every unit in one table, with the failing paths below it.
# Usage: layout_report.sh PNR_DIR UNIT...
set -uo pipefail

pnr_dir=$1
shift
failed=0
paths=()

printf '%-12s %7s %8s %8s %8s %8s %8s %4s %-11s %4s %4s %4s\n' \
  unit cells setup_wc hold_wc setup_bc hold_bc unrouted drc equivalence syn pnr eq
for unit in "$@"; do
  dir=$pnr_dir/$unit
  timing=$dir/timing.txt
  route_json=$dir/logs/asap7/$unit/base/5_2_route.json

  field() {
    awk -v key="$1" '$1 == key { value = $2 } END { if (value != "") print value; else print "missing" }' "$timing" 2>/dev/null || echo missing
  }
  cells=$(field cells)
  setup_wc=$(field setup_WC)
  hold_wc=$(field hold_WC)
  setup_bc=$(field setup_BC)
  hold_bc=$(field hold_BC)
  unrouted=$(field unrouted)
  drc=$(grep -oE '"detailedroute__route__drc_errors": *[0-9]+' "$route_json" 2>/dev/null | grep -oE '[0-9]+$' || echo missing)

  equivalence=missing
  if [[ -f $dir/equiv/result.txt ]]; then
    read -r _ _ _ status _ < "$dir/equiv/result.txt"
    if [[ $status == 0 ]] && grep -q 'EQUIVALENT' "$dir/equiv/result.txt"; then
      equivalence=equal
    else
      equivalence="exit_$status"
    fi
  fi

  # Minutes for synthesis, layout and equivalence
  minutes() {
    [[ -f $dir/$1 && -f $dir/$2 ]] || { echo -; return; }
    echo $(( ($(cat "$dir/$2") - $(cat "$dir/$1") + 59) / 60 ))
  }
  synth_min=$(minutes start.txt synth_done.txt)
  layout_min=$(minutes synth_done.txt layout_done.txt)
  equiv_min=$(minutes layout_done.txt equiv_done.txt)

  printf '%-12s %7s %8s %8s %8s %8s %8s %4s %-11s %4s %4s %4s\n' "$unit" "$cells" \
    "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc" "$unrouted" "$drc" "$equivalence" \
    "$synth_min" "$layout_min" "$equiv_min"

  for value in "$cells" "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc" "$unrouted" "$drc"; do
    [[ $value =~ ^-?[0-9.]+$ ]] || failed=1
  done
  for slack in "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc"; do
    [[ $slack =~ ^- || $slack == missing ]] && failed=1
  done
  [[ $unrouted == 0 && $drc == 0 && $equivalence == equal ]] || failed=1

  if [[ -f $timing ]]; then
    while read -r _ check corner start end slack; do
      paths+=("$unit $check $corner $start $end $slack")
    done < <(grep '^path ' "$timing")
  fi
done

if [[ ${#paths[@]} -gt 0 ]]; then
  echo
  echo "failing paths (unit, check, corner, start, end, slack in ps)"
  printf '%s\n' "${paths[@]}"
fi

if [[ $failed -ne 0 ]]; then
  echo "layout: FAILED"
  exit 1
fi
echo "layout: every unit routed, clean and equal, with no negative slack"

#!/usr/bin/env bash
# Runs every SymbiYosys job of dv/formal and prints one line per property.
# Fails on any failed, undecided or missing result.
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-build}
RTL_DIR=${RTL_DIR:-rtl}
JOBS=${FORMAL_JOBS:-"cmpl ack resp"}
out=$(mkdir -p "$BUILD_DIR/formal" && cd "$BUILD_DIR/formal" && pwd)

[[ -n "${JOBS// /}" ]] || { echo "formal: no jobs to run"; exit 1; }
for tool in sby yosys yosys-abc; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found"; exit 1; }
done

# The front end reads no concurrent assertions, so they are blanked in copies
sources=(tsh_pkg.sv)
mapfile -t -O 1 sources < <(cat "$RTL_DIR/common.f" "$RTL_DIR/macros.f" \
  "$RTL_DIR/cmpl/cmpl.f" "$RTL_DIR/ack/ack.f" "$RTL_DIR/resp/resp.f" \
  | sed "s|^rtl/||" | grep -v '^tsh_pkg.sv$' | sort -u)
rm -rf "$out/rtl"
mkdir -p "$out/rtl"
: > "$out/rtl.f"
for file in "${sources[@]}"; do
  [[ -f "$RTL_DIR/$file" ]] || { echo "formal: $RTL_DIR/$file is missing"; exit 1; }
  mkdir -p "$out/rtl/$(dirname "$file")"
  perl dv/formal/strip_sva.pl < "$RTL_DIR/$file" > "$out/rtl/$file"
  echo "$out/rtl/$file" >> "$out/rtl.f"
done

# One job per property group
for job in $JOBS; do
  cp dv/formal/"$job".sby dv/formal/fv_"$job".sv "$out/"
  [[ -f dv/formal/fv_"$job"_env.sv ]] && cp dv/formal/fv_"$job"_env.sv "$out/"
  (cd "$out" && rm -rf "$job" && timeout "${FORMAL_TIMEOUT:-1500}" sby -f "$job.sby" > "$job.log" 2>&1) &
done
wait

# Summary
failed=0
printf '%-8s %-28s %-18s %-10s %-8s %s\n' job property engine depth result seconds
for job in $JOBS; do
  log=$out/$job.log
  status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$log" | tail -1)
  mode=$(sed -n 's/^mode *//p' "dv/formal/$job.sby")
  depth=$(sed -n 's/^depth *//p' "dv/formal/$job.sby")
  engine=$(sed -n '/^\[engines\]/{n;p}' "dv/formal/$job.sby" | tr ' ' '-')
  seconds=$(sed -n 's/.*summary: Elapsed clock time \[H:MM:SS (secs)\]: .*(\([0-9]*\))/\1/p' "$log" | tail -1)
  [[ "$mode" == prove ]] && depth=proved
  [[ "$status" == PASS ]] || failed=1
  mapfile -t props < <(sed -n 's/^ *\([a-z_0-9]*\) : assert.*/\1/p' "dv/formal/fv_$job.sv")
  [[ ${#props[@]} -gt 0 ]] || { echo "formal: no properties in fv_$job.sv"; failed=1; }
  for prop in "${props[@]}"; do
    result=${status:-ERROR}
    if [[ "$status" == FAIL ]]; then
      if grep -q "failed assertion fv_$job\.$prop\b\|failed assertion .*\b$prop\b" "$log"; then
        result=FAIL
        step=$(grep -o "failed assertion .*\b$prop\b.* step [0-9]*" "$log" | head -1 | sed 's/.* step //')
        result="FAIL@$step"
      else
        result=undecided
      fi
    fi
    printf '%-8s %-28s %-18s %-10s %-8s %s\n' "$job" "$prop" "$engine" "$depth" "$result" "${seconds:--}"
  done
done

if [[ $failed -ne 0 ]]; then
  echo "formal: FAILED (logs in $out)"
  exit 1
fi
echo "formal: all properties hold"

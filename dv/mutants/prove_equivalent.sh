#!/usr/bin/env bash
# Runs the eqy proof of every mutant listed in equivalent.tsv, or of the named ones.
# Usage: prove_equivalent.sh [ID...]
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-build}
JOBS=${JOBS:-$(nproc)}
EQY_TIMEOUT=${EQY_TIMEOUT:-1800}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
proofs=dv/mutants/equivalent.tsv

for tool in eqy yosys; do
  command -v "$tool" > /dev/null || { echo "equivalence: $tool not found"; exit 1; }
done
[[ -f "$table" && -f "$proofs" ]] || { echo "equivalence: $table or $proofs is missing"; exit 1; }

mkdir -p "$BUILD_DIR"
work=$(cd "$BUILD_DIR" && pwd)/equivalence

# Proof jobs
declare -A job_of=()
order=()
while IFS=$'\t' read -r id reason job; do
  [[ -z "$id" || "$id" == \#* || "$id" == "id" ]] && continue
  [[ -n "$reason" && -n "$job" ]] || { echo "$proofs: $id needs a reason and a proof job"; exit 1; }
  job_of[$id]=$job
  order+=("$id")
done < "$proofs"
[[ $# -gt 0 ]] && order=("$@")

# One proof: unmutated and mutated copies of rtl/ side by side, then eqy
prove() {
  local id=$1 job=${job_of[$1]:-} dir=$work/$1 row file line old new at
  if [[ -z "$job" || ! -f "$job" ]]; then
    echo "no proof job"
    return
  fi
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [[ -z "$row" ]]; then
    echo "no row in $table"
    return
  fi
  IFS=$'\t' read -r _ _ file line _ _ old new _ _ <<< "$row"

  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r rtl "$dir/gold/"
  cp -r rtl "$dir/gate/"
  if ! at=$(bash dv/mutants/apply_mutant.sh "$dir/gate/$file" "$line" "$old" "$new"); then
    echo "line gone from $file"
    return
  fi
  cp "$job" "$dir/proof.eqy"

  # abc hangs with a long TMPDIR and no TERM
  (cd "$dir" && TMPDIR=/tmp timeout "$EQY_TIMEOUT" eqy -f -j "$JOBS" proof.eqy) > "$dir/eqy.log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]] && grep -q 'DONE (PASS, rc=0)' "$dir/eqy.log" \
      && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
    echo "proved"
  elif [[ $rc -eq 124 ]]; then
    echo "time-out after $EQY_TIMEOUT s"
  else
    echo "not proved: $(grep -m1 -E 'Failed to prove|ERROR' "$dir/eqy.log" | sed 's/^EQY [0-9:]* //' | cut -c1-100)"
  fi
}

failed=0
mkdir -p "$work"
for id in "${order[@]}"; do
  result=$(prove "$id")
  printf '%-4s %-36s %s\n' "$id" "${job_of[$id]:-}" "$result"
  echo "$result" > "$work/$id.result"
  [[ "$result" == proved ]] || failed=1
done

if [[ $failed -ne 0 ]]; then
  echo "equivalence: FAILED (logs in $work)"
  exit 1
fi
echo "equivalence: every listed mutant proved equivalent"

#!/usr/bin/env bash
# Runs every active row of the mutant table on its own copy of the design.
# Usage: run_mutants.sh [ID...]   (named rows run whatever their status)
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-build}
TEST_LIST=${TEST_LIST:-dv/tests.list}
JOBS=${JOBS:-$(nproc)}
SIM_RUN=${SIM_RUN:-}
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-600}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waivers.tsv
proofs=dv/mutants/equivalent.tsv
MAX_WAIVERS=2

mkdir -p "$BUILD_DIR"
work=$(cd "$BUILD_DIR" && pwd)/mutants
test_list=$(cd "$(dirname "$TEST_LIST")" && pwd)/$(basename "$TEST_LIST")

# Copy of the design and testbench, with the row's test alone in its list
make_copy() {
  local dir=$1 test=$2
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv "$dir"/
  [[ -d include ]] && cp -r include "$dir"/
  awk -v name="$test" '$1 == name' "$test_list" > "$dir/tests.list"
  [[ -s "$dir/tests.list" ]]
}

# Elaboration of the test's build, so that a change that does not build is never
# taken for a failing test
builds() {
  local dir=$1 test=$2 top filelist
  read -r _ top filelist _ < "$dir/tests.list"
  (cd "$dir" && slang -q --top "$top" -f "$filelist") > "$dir/elab.log" 2>&1
}

# Test run on a copy: pass, fail, timeout or crash
run_test() {
  local dir=$1 test=$2 result log
  (cd "$dir" && BUILD_DIR="$dir/build" TEST_LIST="$dir/tests.list" SIM_RUN="$SIM_RUN" JOBS=1 \
    TEST_TIMEOUT="$MUTANT_TIMEOUT" bash dv/run_tests.sh) > "$dir/run.log" 2>&1
  log=$dir/build/test/$test.log
  result=$dir/build/test/$test.result
  if [[ ! -f "$result" || ! -f "$log" ]]; then
    echo "crash"
  elif grep -q '^=== exit status 124$' "$log"; then
    echo "timeout"
  elif grep -Eq '^=== exit status (129|1[3-9][0-9]|2[0-9][0-9])$' "$log"; then
    echo "crash"
  elif [[ "$(cat "$result")" == "PASS" ]]; then
    echo "pass"
  else
    echo "fail"
  fi
}

# First line of the log that tells why the test failed
failure_of() {
  local log=$1
  { grep -Ei 'watchdog|(error|fatal)[^ ]*:' "$log"; grep -i 'TEST FAILED' "$log"; } | head -1 \
    | tr '\t' ' ' | cut -c1-100
}

# One row: apply, build, run
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 test=$5 old=$6 new=$7
  local dir=$work/$id verdict detail=""

  if ! make_copy "$dir" "$test"; then
    printf '%s\t%s\t%s\n' "$id" "not-applied" "test $test is not in $TEST_LIST" > "$work/$id.verdict"
    return
  fi

  local at
  if ! at=$(bash "$root/dv/mutants/apply_mutant.sh" "$dir/$file" "$line" "$old" "$new"); then
    printf '%s\t%s\t%s\n' "$id" "not-applied" "line gone from $file" > "$work/$id.verdict"
    return
  fi
  [[ "$at" != "$line" ]] && detail="moved to line $at; "

  if ! builds "$dir" "$test"; then
    printf '%s\t%s\t%s\n' "$id" "build-error" "${detail}$(grep -m1 -i error "$dir/elab.log" | cut -c1-100)" \
      > "$work/$id.verdict"
    return
  fi

  case $(run_test "$dir" "$test") in
    fail)    verdict=killed;   detail+=$(failure_of "$dir/build/test/$test.log") ;;
    pass)    verdict=survived; detail+="every seed passed" ;;
    timeout) verdict=timeout;  detail+="wall-clock limit of ${MUTANT_TIMEOUT} s" ;;
    *)       verdict=crash;    detail+="the simulator did not finish (see $dir/run.log)" ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$detail" > "$work/$id.verdict"
}

# Unmutated run of one test, so that a test that already fails kills nothing
run_baseline() {
  local test=$1 dir=$work/baseline/$1 state
  if make_copy "$dir" "$test" && builds "$dir" "$test"; then
    state=$(run_test "$dir" "$test")
  else
    state=missing
  fi
  echo "$state" > "$work/baseline/$test.state"
}

if [[ "${1:-}" == "--row" ]]; then
  shift
  run_row "$@"
  exit 0
fi
if [[ "${1:-}" == "--baseline" ]]; then
  run_baseline "$2"
  exit 0
fi

# Checks before any run
[[ -n "$SIM_RUN" && -x "$SIM_RUN" ]] || { echo "simulator hook not set or not executable: '$SIM_RUN'"; exit 1; }
command -v slang > /dev/null || { echo "mutants: slang not found"; exit 1; }
[[ -f "$table" ]] || { echo "$table is missing"; exit 1; }
[[ -f "$test_list" ]] || { echo "$TEST_LIST is missing"; exit 1; }
[[ -f "$waivers" ]] || { echo "$waivers is missing"; exit 1; }
[[ -f "$proofs" ]] || { echo "$proofs is missing"; exit 1; }

declare -A waiver_of=()
while IFS=$'\t' read -r id reason; do
  [[ -z "$id" || "$id" == \#* || "$id" == "id" ]] && continue
  [[ -n "$reason" ]] || { echo "$waivers: $id has no reason"; exit 1; }
  waiver_of[$id]=$reason
done < "$waivers"
if [[ ${#waiver_of[@]} -gt $MAX_WAIVERS ]]; then
  echo "$waivers: ${#waiver_of[@]} waivers, at most $MAX_WAIVERS allowed"
  exit 1
fi

# A row listed here is not a waiver: it counts only when its proof passes in this run
declare -A proof_of=()
while IFS=$'\t' read -r id reason job; do
  [[ -z "$id" || "$id" == \#* || "$id" == "id" ]] && continue
  [[ -n "$reason" && -n "$job" ]] || { echo "$proofs: $id needs a reason and a proof job"; exit 1; }
  [[ -z "${waiver_of[$id]:-}" ]] || { echo "$id is both waived and listed as equivalent"; exit 1; }
  proof_of[$id]=$job
done < "$proofs"

# Rows to run
declare -A wanted=()
for id in "$@"; do wanted[$id]=1; done
ids=()
declare -A unit_of=() class_of=() test_of=()
rows_file=$(mktemp)
trap 'rm -f "$rows_file"' EXIT
while IFS=$'\t' read -r id unit file line class operator old new test status; do
  [[ -z "$id" || "$id" == \#* || "$id" == "id" ]] && continue
  if [[ -z "$status" ]]; then
    echo "$table: bad row $id"
    exit 1
  fi
  if [[ $# -gt 0 ]]; then
    [[ -n "${wanted[$id]:-}" ]] || continue
    unset "wanted[$id]"
  elif [[ "$status" != "active" ]]; then
    continue
  fi
  ids+=("$id")
  unit_of[$id]=$unit
  class_of[$id]=$class
  test_of[$id]=$test
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$test" "$old" "$new" >> "$rows_file"
done < "$table"

for id in "${!wanted[@]}"; do echo "mutants: no row $id in $table"; exit 1; done
[[ ${#ids[@]} -gt 0 ]] || { echo "mutants: no active rows in $table"; exit 1; }

rm -rf "$work" "$(dirname "$work")/equivalence"
mkdir -p "$work/baseline"

# Baselines, then the rows, all in parallel
tests=$(for id in "${ids[@]}"; do echo "${test_of[$id]}"; done | sort -u)
printf '%s\n' $tests | xargs -P "$JOBS" -I{} bash "$root/dv/mutants/run_mutants.sh" --baseline {}
xargs -0 -n 7 -P "$JOBS" bash "$root/dv/mutants/run_mutants.sh" --row < "$rows_file"

# Equivalence proofs of the listed survivors
to_prove=()
for id in "${ids[@]}"; do
  [[ -n "${proof_of[$id]:-}" && -f "$work/$id.verdict" ]] || continue
  IFS=$'\t' read -r _ verdict _ < "$work/$id.verdict"
  [[ "$verdict" == survived ]] && to_prove+=("$id")
done
if [[ ${#to_prove[@]} -gt 0 ]]; then
  BUILD_DIR="$BUILD_DIR" JOBS="$JOBS" bash dv/mutants/prove_equivalent.sh "${to_prove[@]}" > "$work/equivalence.log" 2>&1
fi

# Verdicts
killed=0
survived=0
equivalent=0
not_applied=0
undecided=0
failed=0
printf '%-4s %-9s %-8s %-9s %-12s %s\n' id unit class test verdict detail
for id in "${ids[@]}"; do
  test=${test_of[$id]}
  verdict=crash
  detail="no verdict written"
  [[ -f "$work/$id.verdict" ]] && IFS=$'\t' read -r _ verdict detail < "$work/$id.verdict"
  base=$(cat "$work/baseline/$test.state" 2>/dev/null || echo missing)
  if [[ "$verdict" == "killed" || "$verdict" == "survived" ]] && [[ "$base" != "pass" ]]; then
    verdict=undecided
    detail="unmutated $test gives '$base'"
  fi
  case $verdict in
    killed)
      killed=$((killed + 1)) ;;
    survived)
      proof=$(cat "$(dirname "$work")/equivalence/$id.result" 2>/dev/null || echo "no proof run")
      if [[ -n "${proof_of[$id]:-}" && "$proof" == proved ]]; then
        equivalent=$((equivalent + 1))
        verdict="equivalent"
        detail="proved by ${proof_of[$id]}"
      elif [[ -n "${proof_of[$id]:-}" ]]; then
        survived=$((survived + 1))
        detail="equivalence $proof"
        failed=1
      elif [[ -n "${waiver_of[$id]:-}" ]]; then
        survived=$((survived + 1))
        verdict=waived
        detail="${waiver_of[$id]}"
      else
        survived=$((survived + 1))
        failed=1
      fi ;;
    not-applied|build-error)
      not_applied=$((not_applied + 1))
      failed=1 ;;
    *)
      undecided=$((undecided + 1))
      failed=1 ;;
  esac
  printf '%-4s %-9s %-8s %-9s %-12s %s\n' "$id" "${unit_of[$id]}" "${class_of[$id]}" "$test" "$verdict" "$detail"
done

[[ $undecided -gt 0 ]] && echo "mutants: $undecided undecided (time-out, crash or failing unmutated test)"
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $not_applied not applied"
[[ $failed -eq 0 ]]

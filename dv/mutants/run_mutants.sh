#!/usr/bin/env bash
# Runs every active row of the mutant table, or the named rows, each on its own copy.
set -uo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/../.."
root=$PWD

BUILD_DIR=${BUILD_DIR:-build}
TEST_LIST=${TEST_LIST:-dv/tests.list}
JOBS=${JOBS:-$(nproc)}
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-600}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
mkdir -p "$BUILD_DIR"
work=$(cd "$BUILD_DIR" && pwd)/mutants
test_list=$(realpath -m "$TEST_LIST")

# Copy of the design and testbench with one test in its list, and its result:
# pass, fail, timeout, crash, or build-error when slang cannot elaborate it
copy() {
  rm -rf "$1" && mkdir -p "$1" && cp -r rtl dv "$1"/ && { [[ ! -d include ]] || cp -r include "$1"/; }
  awk -v name="$2" '$1 == name' "$test_list" > "$1/tests.list"
  [[ -s "$1/tests.list" ]]
}
run() {
  local dir=$1 test=$2 top filelist log=$1/build/test/$2.log
  read -r _ top filelist _ < "$dir/tests.list"
  (cd "$dir" && slang -q --top "$top" -f "$filelist") > "$dir/elab.log" 2>&1 || { echo build-error; return; }
  (cd "$dir" && BUILD_DIR=build TEST_LIST=tests.list JOBS=1 TEST_TIMEOUT="$MUTANT_TIMEOUT" \
    bash dv/run_tests.sh) > "$dir/run.log" 2>&1
  if [[ ! -f "$dir/build/test/$test.result" || ! -f "$log" ]]; then echo crash
  elif grep -q '^=== exit status 124$' "$log"; then echo timeout
  elif grep -Eq '^=== exit status (129|1[3-9][0-9]|2[0-9][0-9])$' "$log"; then echo crash
  elif [[ $(cat "$dir/build/test/$test.result") == PASS ]]; then echo pass
  else echo fail
  fi
}

case ${1:-} in
  --baseline)
    dir=$work/baseline/$2
    if copy "$dir" "$2"; then run "$dir" "$2"; else echo missing; fi > "$work/baseline/$2.state"
    exit 0 ;;
  --row)
    id=$2 file=$3 line=$4 test=$5 old=$6 new=$7 dir=$work/$2 moved=""
    {
      if ! copy "$dir" "$test"; then
        printf 'not-applied\ttest %s is not in %s\n' "$test" "$TEST_LIST"
      elif ! at=$(bash dv/mutants/apply_mutant.sh "$dir/$file" "$line" "$old" "$new"); then
        printf 'not-applied\tline gone from %s\n' "$file"
      else
        [[ $at != "$line" ]] && moved="moved to line $at; "
        case $(run "$dir" "$test") in
          fail) printf 'killed\t%s%s\n' "$moved" "$({ grep -Ei 'watchdog|(error|fatal)[^ ]*:' "$dir/build/test/$test.log"
                  grep -i 'TEST FAILED' "$dir/build/test/$test.log"; } | head -1 | tr '\t' ' ' | cut -c1-100)" ;;
          pass) printf 'survived\t%severy seed passed\n' "$moved" ;;
          timeout) printf 'timeout\t%swall-clock limit of %s s\n' "$moved" "$MUTANT_TIMEOUT" ;;
          build-error) printf 'build-error\t%s%s\n' "$moved" "$(grep -m1 -i error "$dir/elab.log" | cut -c1-100)" ;;
          *) printf 'crash\t%sthe simulator did not finish (see %s/run.log)\n' "$moved" "$dir" ;;
        esac
      fi
    } > "$work/$id.verdict"
    exit 0 ;;
esac

[[ -n ${SIM_RUN:-} && -x ${SIM_RUN:-} ]] || { echo "simulator hook not set or not executable: '${SIM_RUN:-}'"; exit 1; }
command -v slang > /dev/null || { echo "mutants: slang not found"; exit 1; }
for file in "$table" "$test_list" dv/mutants/waivers.tsv dv/mutants/equivalent.tsv; do
  [[ -f $file ]] || { echo "$file is missing"; exit 1; }
done

# Waivers, at most two, and equivalence proofs, which count only when they pass in this run
declare -A waiver_of=() proof_of=() wanted=()
while IFS=$'\t' read -r id reason; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  [[ -n $reason ]] || { echo "waivers.tsv: $id has no reason"; exit 1; }
  waiver_of[$id]=$reason
done < dv/mutants/waivers.tsv
(( ${#waiver_of[@]} <= 2 )) || { echo "waivers.tsv: ${#waiver_of[@]} waivers, at most 2 allowed"; exit 1; }
while IFS=$'\t' read -r id reason job; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  [[ -n $reason && -n $job ]] || { echo "equivalent.tsv: $id needs a reason and a proof job"; exit 1; }
  [[ -z ${waiver_of[$id]:-} ]] || { echo "$id is both waived and listed as equivalent"; exit 1; }
  proof_of[$id]=$job
done < dv/mutants/equivalent.tsv

rm -rf "$work" "$(dirname "$work")/equivalence"
mkdir -p "$work/baseline"

# Rows, read by the names of the header's columns
for id in "$@"; do wanted[$id]=1; done
rows=$(awk -F'\t' -v named="$*" '
  /^#/ || NF == 0 { next }
  $1 == "id" { for (i = 1; i <= NF; i++) col[$i] = i; next }
  {
    if (!("status" in col) || $col["status"] == "") { print "bad\t" $1; exit }
    if (named == "" ? $col["status"] != "active" : index(" " named " ", " " $1 " ") == 0) next
    print $col["id"] "\t" $col["unit"] "\t" $col["class"] "\t" $col["file"] "\t" $col["line"] "\t" \
          $col["test"] "\t" $col["old"] "\t" $col["new"]
  }' "$table")
ids=() tests=()
declare -A unit_of=() class_of=() test_of=()
while IFS=$'\t' read -r id unit class file line test old new; do
  [[ -z $id ]] && continue
  [[ $id == bad ]] && { echo "$table: bad row $unit"; exit 1; }
  ids+=("$id") tests+=("$test")
  unit_of[$id]=$unit class_of[$id]=$class test_of[$id]=$test
  unset "wanted[$id]"
  printf '%s\0' "$id" "$file" "$line" "$test" "$old" "$new" >> "$work/rows"
done <<< "$rows"
for id in "${!wanted[@]}"; do echo "mutants: no row $id in $table"; exit 1; done
(( ${#ids[@]} > 0 )) || { echo "mutants: no active rows in $table"; exit 1; }

# Unmutated runs of each test, then the rows, in parallel
printf '%s\n' "${tests[@]}" | sort -u | xargs -P "$JOBS" -I{} bash dv/mutants/run_mutants.sh --baseline {}
xargs -0 -n 6 -P "$JOBS" bash dv/mutants/run_mutants.sh --row < "$work/rows"

# Proofs of the listed survivors
to_prove=()
for id in "${ids[@]}"; do
  [[ -n ${proof_of[$id]:-} ]] && grep -q '^survived' "$work/$id.verdict" 2> /dev/null && to_prove+=("$id")
done
(( ${#to_prove[@]} == 0 )) || BUILD_DIR="$BUILD_DIR" JOBS="$JOBS" bash dv/mutants/prove_equivalent.sh "${to_prove[@]}" \
  > "$work/equivalence.log" 2>&1

# Verdicts
killed=0 survived=0 equivalent=0 not_applied=0 undecided=0 failed=0
printf '%-4s %-9s %-8s %-9s %-12s %s\n' id unit class test verdict detail
for id in "${ids[@]}"; do
  test=${test_of[$id]} verdict=crash detail="no verdict written"
  [[ -f $work/$id.verdict ]] && IFS=$'\t' read -r verdict detail < "$work/$id.verdict"
  base=$(cat "$work/baseline/$test.state" 2> /dev/null || echo missing)
  if [[ $verdict == killed || $verdict == survived ]] && [[ $base != pass ]]; then
    verdict=undecided detail="unmutated $test gives '$base'"
  fi
  proof=$(cat "$(dirname "$work")/equivalence/$id.result" 2> /dev/null || echo "no proof run")
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [[ -n ${proof_of[$id]:-} && $proof == proved ]]; then
        equivalent=$((equivalent + 1)) verdict=equivalent detail="proved by ${proof_of[$id]}"
      else
        survived=$((survived + 1))
        if [[ -n ${proof_of[$id]:-} ]]; then detail="equivalence $proof" failed=1
        elif [[ -n ${waiver_of[$id]:-} ]]; then verdict=waived detail=${waiver_of[$id]}
        else failed=1
        fi
      fi ;;
    not-applied | build-error) not_applied=$((not_applied + 1)) failed=1 ;;
    *) undecided=$((undecided + 1)) failed=1 ;;
  esac
  printf '%-4s %-9s %-8s %-9s %-12s %s\n' "$id" "${unit_of[$id]}" "${class_of[$id]}" "$test" "$verdict" "$detail"
done

(( undecided == 0 )) || echo "mutants: $undecided undecided (time-out, crash or failing unmutated test)"
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $not_applied not applied"
(( failed == 0 ))

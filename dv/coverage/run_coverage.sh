#!/usr/bin/env bash
# Line and branch coverage of rtl/ from the tests of dv/tests.list, run in Verilator.
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-build}
TEST_LIST=${TEST_LIST:-dv/tests.list}
COVERAGE_TESTS=${COVERAGE_TESTS-dv/coverage/tests.txt}
JOBS=${JOBS:-$(nproc)}
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
BUILD_THREADS=${BUILD_THREADS:-4}
EXCLUSIONS=dv/coverage/exclusions.txt
out=$(mkdir -p "$BUILD_DIR/coverage" && cd "$BUILD_DIR/coverage" && pwd)

# Build one testbench: NAME TOP FILELIST
build_one() {
  local name=$1 top=$2 filelist=$3
  local dir=$out/build/$name
  local extra=()
  local source=$out/logs/source_$name.sv
  local start=$SECONDS

  verilator -E -P -f "$filelist" > "$source" 2> /dev/null

  # Cover properties for the modules this testbench contains
  for bind in dv/coverage/cover_*.sv; do
    [[ -f "$bind" ]] || continue
    local module
    module=$(sed -n 's/^bind \([a-z_0-9]*\) .*/\1/p' "$bind" | head -1)
    grep -q "^ *module $module\b" "$source" && extra+=("$bind")
  done

  # The DPI-C helpers only where imported, as Verilator leaves out its open-array support otherwise
  if grep -q 'import "DPI-C"' "$source"; then
    extra+=(dv/common/tsh_crc_dpi.c -LDFLAGS -lz)
  fi

  rm -rf "$dir"
  mkdir -p "$dir"
  if verilator --binary --timing --assert --coverage-line --coverage-user \
       -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
       --top-module "$top" -f "$filelist" "${extra[@]}" \
       --output-split 4000 -MAKEFLAGS "OPT_FAST=-O1" \
       --Mdir "$dir" -o sim -j "$BUILD_THREADS" > "$out/logs/build_$name.log" 2>&1 \
     && [[ -x "$dir/sim" ]]; then
    echo PASS > "$out/logs/build_$name.result"
  else
    echo FAIL > "$out/logs/build_$name.result"
  fi
  echo $((SECONDS - start)) > "$out/logs/build_$name.seconds"
}

# One test at one seed: NAME BUILD SEED PLUSARGS
run_one() {
  local name=$1 build=$2 seed=$3 plusargs=$4
  local log=$out/logs/run_$name.seed$seed.log
  local args=()

  [[ "$plusargs" != "-" ]] && IFS=, read -r -a args <<< "$plusargs"
  local pcap_dir=$out/pcap/$name.seed$seed
  rm -rf "$out/data/$name.seed$seed.dat" "$pcap_dir"
  mkdir -p "$pcap_dir"
  local start=$SECONDS
  timeout "$TEST_TIMEOUT" "$out/build/$build/sim" +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/data/$name.seed$seed.dat" +PCAP_DIR="$pcap_dir" "${args[@]}" > "$log" 2>&1
  local status=$?
  echo $((SECONDS - start)) > "$out/logs/run_$name.seed$seed.seconds"
  if [[ $status -ne 0 ]]; then
    echo "=== exit status $status" >> "$log"
    echo FAIL > "$out/logs/run_$name.seed$seed.result"
  elif ! grep -q "TEST PASSED" "$log"; then
    echo "=== no TEST PASSED line" >> "$log"
    echo FAIL > "$out/logs/run_$name.seed$seed.result"
  elif [[ ! -s "$out/data/$name.seed$seed.dat" ]]; then
    echo "=== no coverage data written" >> "$log"
    echo FAIL > "$out/logs/run_$name.seed$seed.result"
  else
    echo PASS > "$out/logs/run_$name.seed$seed.result"
  fi
}

case "${1:-}" in
  --build) shift; build_one "$@"; exit 0 ;;
  --run) shift; run_one "$@"; exit 0 ;;
esac

for tool in verilator verilator_coverage python3; do
  command -v "$tool" > /dev/null || { echo "coverage: $tool not found"; exit 1; }
done
[[ -f "$TEST_LIST" ]] || { echo "coverage: $TEST_LIST is missing"; exit 1; }
[[ -f "$EXCLUSIONS" ]] || { echo "coverage: $EXCLUSIONS is missing"; exit 1; }
rm -rf "$out/logs" "$out/data" "$out/pcap" "$out/annotated"
mkdir -p "$out/logs" "$out/data" "$out/build"

# The coverage set: lines of the test list named in COVERAGE_TESTS, with its seeds
# where it gives them. An empty COVERAGE_TESTS takes the whole list.
selected=$out/tests.list
if [[ -z "$COVERAGE_TESTS" ]]; then
  cp "$TEST_LIST" "$selected"
else
  [[ -f "$COVERAGE_TESTS" ]] || { echo "coverage: $COVERAGE_TESTS is missing"; exit 1; }
  : > "$selected"
  while read -r name seeds rest; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    line=$(awk -v name="$name" '$1 == name' "$TEST_LIST")
    [[ -n "$line" ]] || { echo "coverage: $name of $COVERAGE_TESTS is not in $TEST_LIST"; exit 1; }
    if [[ -n "$seeds" ]]; then
      line=$(awk -v seeds="$seeds" '{ $4 = seeds; print }' <<< "$line")
    fi
    echo "$line" >> "$selected"
  done < "$COVERAGE_TESTS"
fi

# Testbenches left out of the measurement
declare -A skip_reason
while read -r kind target reason; do
  [[ "$kind" == "testbench" ]] && skip_reason[$target]=$reason
done < <(grep -v '^\s*#' "$EXCLUSIONS")

# Parse the list and name one build per testbench
declare -A build_of status_of reason_of skipped
builds=()
tests=()
build_jobs=$out/build_jobs.txt
run_jobs=$out/run_jobs.txt
: > "$build_jobs"
: > "$run_jobs"
while read -r name top filelist seeds plusargs status reason; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  if [[ -z "$status" || ( "$status" != "pass" && "$status" != "known-fail" ) ]]; then
    echo "coverage: $TEST_LIST: bad line for $name"
    exit 1
  fi
  if [[ -n "${skip_reason[$top]:-}" ]]; then
    skipped[$top]="${skipped[$top]:-} $name"
    continue
  fi
  [[ -f "$filelist" ]] || { echo "coverage: $filelist of $name is missing"; exit 1; }
  key="$top $filelist"
  if [[ -z "${build_of[$key]:-}" ]]; then
    build="$top"
    [[ " ${builds[*]} " == *" $build "* ]] && build="${top}_${#builds[@]}"
    build_of[$key]=$build
    builds+=("$build")
    printf '%s\0%s\0%s\0' "$build" "$top" "$filelist" >> "$build_jobs"
  fi
  tests+=("$name")
  status_of[$name]=$status
  reason_of[$name]=$reason
  for seed in ${seeds//,/ }; do
    printf '%s\0%s\0%s\0%s\0' "$name" "${build_of[$key]}" "$seed" "$plusargs" >> "$run_jobs"
  done
done < "$selected"
for top in "${!skipped[@]}"; do
  echo "NOT MEASURED     testbench $top (${skip_reason[$top]}):${skipped[$top]}"
done
[[ ${#tests[@]} -gt 0 ]] || { echo "coverage: no tests selected from $TEST_LIST"; exit 1; }

# Build every testbench once
echo "coverage: building ${#builds[@]} testbenches"
xargs -0 -n 3 -P "$JOBS" bash "$root/dv/coverage/run_coverage.sh" --build < "$build_jobs"
failed=0
for build in "${builds[@]}"; do
  if [[ "$(cat "$out/logs/build_$build.result" 2> /dev/null)" != "PASS" ]]; then
    echo "BUILD FAILED     $build (log: $out/logs/build_$build.log)"
    grep -m 5 '^%Error' "$out/logs/build_$build.log"
    failed=1
  fi
done
[[ $failed -eq 0 ]] || { echo "coverage: FAILED"; exit 1; }

# Run every test at every seed
echo "coverage: running ${#tests[@]} tests"
xargs -0 -n 4 -P "$JOBS" bash "$root/dv/coverage/run_coverage.sh" --run < "$run_jobs"

# Verdicts, and the data of passing runs
data=()
for name in "${tests[@]}"; do
  result=PASS
  for file in "$out/logs/run_$name".seed*.result; do
    [[ "$(cat "$file" 2> /dev/null)" == "PASS" ]] || result=FAIL
  done
  seconds=$(cat "$out/logs/run_$name".seed*.seconds 2> /dev/null | awk '{ total += $1 } END { print total + 0 }')
  echo "$name $seconds" >> "$out/logs/seconds.txt"
  if [[ "${status_of[$name]}" == "known-fail" ]]; then
    if [[ "$result" == "PASS" ]]; then
      echo "UNEXPECTED PASS  $name (listed as known failure: ${reason_of[$name]})"
      data+=("$out/data/$name".seed*.dat)
    else
      echo "KNOWN FAIL       $name (${reason_of[$name]}, not measured)"
    fi
  elif [[ "$result" == "PASS" ]]; then
    echo "PASS             $name"
    data+=("$out/data/$name".seed*.dat)
  else
    echo "FAIL             $name (logs: $out/logs/run_$name.seed*.log)"
    failed=1
  fi
done
[[ ${#data[@]} -gt 0 ]] || { echo "coverage: no passing run"; exit 1; }

# Merge, annotate and sum up over rtl/
verilator_coverage --write "$out/merged.dat" "${data[@]}" || { echo "coverage: merge failed"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > /dev/null \
  || { echo "coverage: annotation failed"; exit 1; }
python3 dv/coverage/summarize.py "$out/merged.dat" "$EXCLUSIONS" "$out" dv/coverage/cover_*.sv || failed=1

if [[ $failed -ne 0 ]]; then
  echo "coverage: FAILED"
  exit 1
fi
echo "coverage: passed"

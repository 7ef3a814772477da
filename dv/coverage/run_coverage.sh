#!/usr/bin/env bash
# Line and branch coverage of rtl/ from the coverage set of dv/tests.list, run in Verilator.
set -uo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/../.."

BUILD_DIR=${BUILD_DIR:-build}
TEST_LIST=${TEST_LIST:-dv/tests.list}
COVERAGE_TESTS=${COVERAGE_TESTS-dv/coverage/tests.txt}
JOBS=${JOBS:-$(nproc)}
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
BUILD_THREADS=${BUILD_THREADS:-4}
EXCLUSIONS=dv/coverage/exclusions.txt
out=$(mkdir -p "$BUILD_DIR/coverage" && cd "$BUILD_DIR/coverage" && pwd)

case ${1:-} in
  # One testbench, with the cover binds of the modules it contains
  --build)
    build=$2 top=$3 filelist=$4 extra=()
    source=$out/logs/source_$build.sv
    verilator -E -P -f "$filelist" > "$source" 2> /dev/null
    for bind in dv/coverage/cover_*.sv; do
      [[ -f $bind ]] && grep -q "^ *module $(sed -n 's/^bind \([a-z_0-9]*\) .*/\1/p' "$bind" | head -1)\b" "$source" && extra+=("$bind")
    done
    # DPI-C only where imported, as Verilator leaves out its open-array support otherwise
    grep -q 'import "DPI-C"' "$source" && extra+=(dv/common/tsh_crc_dpi.c -LDFLAGS -lz)
    rm -rf "$out/build/$build"
    verilator --binary --timing --assert --coverage-line --coverage-user \
      -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD --top-module "$top" -f "$filelist" "${extra[@]}" \
      --output-split 4000 -MAKEFLAGS "OPT_FAST=-O1" --Mdir "$out/build/$build" -o sim -j "$BUILD_THREADS" \
      > "$out/logs/build_$build.log" 2>&1 && [[ -x $out/build/$build/sim ]] && touch "$out/logs/build_$build.ok"
    exit 0 ;;
  # One test at one seed, which passes with TEST PASSED, exit 0 and coverage data
  --run)
    name=$2 build=$3 seed=$4 plusargs=$5 args=() run=$name.seed$4
    [[ $plusargs != - ]] && IFS=, read -r -a args <<< "$plusargs"
    mkdir -p "$out/pcap/$run"
    start=$SECONDS
    timeout "$TEST_TIMEOUT" "$out/build/$build/sim" +verilator+seed+"$seed" \
      +verilator+coverage+file+"$out/data/$run.dat" +PCAP_DIR="$out/pcap/$run" "${args[@]}" > "$out/logs/run_$run.log" 2>&1
    status=$?
    echo $((SECONDS - start)) > "$out/logs/run_$run.seconds"
    if (( status != 0 )); then echo "=== exit status $status"
    elif ! grep -q "TEST PASSED" "$out/logs/run_$run.log"; then echo "=== no TEST PASSED line"
    elif [[ ! -s $out/data/$run.dat ]]; then echo "=== no coverage data written"
    else touch "$out/logs/run_$run.ok"
    fi >> "$out/logs/run_$run.log"
    exit 0 ;;
esac

for tool in verilator verilator_coverage python3; do
  command -v "$tool" > /dev/null || { echo "coverage: $tool not found"; exit 1; }
done
for file in "$TEST_LIST" "$EXCLUSIONS" ${COVERAGE_TESTS:+"$COVERAGE_TESTS"}; do
  [[ -f $file ]] || { echo "coverage: $file is missing"; exit 1; }
done
rm -rf "$out/logs" "$out/data" "$out/pcap" "$out/annotated"
mkdir -p "$out/logs" "$out/data" "$out/build"

# The coverage set: lines of the test list named in COVERAGE_TESTS, with their
# seeds where given, or the whole list when COVERAGE_TESTS is empty
if [[ -z $COVERAGE_TESTS ]]; then
  cp "$TEST_LIST" "$out/tests.list"
else
  while read -r name seeds _; do
    [[ -z $name || $name == \#* ]] && continue
    line=$(awk -v name="$name" '$1 == name' "$TEST_LIST")
    [[ -n $line ]] || { echo "coverage: $name of $COVERAGE_TESTS is not in $TEST_LIST"; exit 1; }
    [[ -n $seeds ]] && line=$(awk -v seeds="$seeds" '{ $4 = seeds; print }' <<< "$line")
    echo "$line"
  done < "$COVERAGE_TESTS" > "$out/tests.list"
fi

# One build per testbench and file list, except the testbenches left out
declare -A skip_reason=() build_of=() status_of=() reason_of=() skipped=()
while read -r kind target reason; do
  [[ $kind == testbench ]] && skip_reason[$target]=$reason
done < <(grep -v '^\s*#' "$EXCLUSIONS")
builds=() tests=()
: > "$out/build_jobs" && : > "$out/run_jobs"
while read -r name top filelist seeds plusargs status reason; do
  [[ -z $name || $name == \#* ]] && continue
  [[ $status == pass || $status == known-fail ]] || { echo "coverage: $TEST_LIST: bad line for $name"; exit 1; }
  if [[ -n ${skip_reason[$top]:-} ]]; then
    skipped[$top]="${skipped[$top]:-} $name"
    continue
  fi
  [[ -f $filelist ]] || { echo "coverage: $filelist of $name is missing"; exit 1; }
  if [[ -z ${build_of[$top $filelist]:-} ]]; then
    build=$top
    [[ " ${builds[*]} " == *" $build "* ]] && build=${top}_${#builds[@]}
    build_of[$top $filelist]=$build
    builds+=("$build")
    printf '%s\0' "$build" "$top" "$filelist" >> "$out/build_jobs"
  fi
  tests+=("$name") status_of[$name]=$status reason_of[$name]=$reason
  for seed in ${seeds//,/ }; do
    printf '%s\0' "$name" "${build_of[$top $filelist]}" "$seed" "$plusargs" >> "$out/run_jobs"
  done
done < "$out/tests.list"
for top in "${!skipped[@]}"; do
  echo "NOT MEASURED     testbench $top (${skip_reason[$top]}):${skipped[$top]}"
done
(( ${#tests[@]} > 0 )) || { echo "coverage: no tests selected from $TEST_LIST"; exit 1; }

echo "coverage: building ${#builds[@]} testbenches"
xargs -0 -n 3 -P "$JOBS" bash dv/coverage/run_coverage.sh --build < "$out/build_jobs"
failed=0
for build in "${builds[@]}"; do
  [[ -f $out/logs/build_$build.ok ]] && continue
  echo "BUILD FAILED     $build (log: $out/logs/build_$build.log)"
  grep -m 5 '^%Error' "$out/logs/build_$build.log"
  failed=1
done
(( failed == 0 )) || { echo "coverage: FAILED"; exit 1; }

echo "coverage: running ${#tests[@]} tests"
xargs -0 -n 4 -P "$JOBS" bash dv/coverage/run_coverage.sh --run < "$out/run_jobs"

# Verdicts, and the data of passing runs
data=()
for name in "${tests[@]}"; do
  passed=1
  for seed in $(awk -v name="$name" '$1 == name { gsub(",", " ", $4); print $4 }' "$out/tests.list"); do
    [[ -f $out/logs/run_$name.seed$seed.ok ]] || passed=0
  done
  echo "$name $(cat "$out/logs/run_$name".seed*.seconds 2> /dev/null | awk '{ s += $1 } END { print s + 0 }')" \
    >> "$out/logs/seconds.txt"
  if [[ ${status_of[$name]} == known-fail ]]; then
    if (( passed )); then
      echo "UNEXPECTED PASS  $name (listed as known failure: ${reason_of[$name]})"
      data+=("$out/data/$name".seed*.dat)
    else
      echo "KNOWN FAIL       $name (${reason_of[$name]}, not measured)"
    fi
  elif (( passed )); then
    echo "PASS             $name"
    data+=("$out/data/$name".seed*.dat)
  else
    echo "FAIL             $name (logs: $out/logs/run_$name.seed*.log)"
    failed=1
  fi
done
(( ${#data[@]} > 0 )) || { echo "coverage: no passing run"; exit 1; }

# Merge, annotate and sum up over rtl/
verilator_coverage --write "$out/merged.dat" "${data[@]}" || { echo "coverage: merge failed"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > /dev/null \
  || { echo "coverage: annotation failed"; exit 1; }
python3 dv/coverage/summarize.py "$out/merged.dat" "$EXCLUSIONS" "$out" dv/coverage/cover_*.sv || failed=1
(( failed == 0 )) || { echo "coverage: FAILED"; exit 1; }
echo "coverage: passed"

#!/usr/bin/env bash
# Runs the tests of dv/tests.list in the simulator, in parallel, and prints
# the counts. A test passes only if every seed exits 0 and prints TEST PASSED.
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-build}
TEST_LIST=${TEST_LIST:-dv/tests.list}
JOBS=${JOBS:-$(nproc)}
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
SIM_RUN=${SIM_RUN:-}
log_dir=$BUILD_DIR/test

# One test: all its seeds in sequence, into one log
run_one() {
  local name=$1 top=$2 filelist=$3 seeds=$4 plusargs=$5
  local log=$log_dir/$name.log
  local verdict=PASS
  local args=()

  [[ "$plusargs" != "-" ]] && IFS=, read -r -a args <<< "$plusargs"
  : > "$log"
  for seed in ${seeds//,/ }; do
    local seed_log=$log_dir/$name.seed$seed.tmp
    echo "=== $name seed $seed" >> "$log"
    # Frame captures of each run go to a folder of their own
    local pcap_dir=$log_dir/pcap/$name/seed$seed
    mkdir -p "$pcap_dir"
    timeout "$TEST_TIMEOUT" "$SIM_RUN" "$top" "$filelist" "$seed" "$dpi_library" "${args[@]}" \
      "+PCAP_DIR=$pcap_dir" > "$seed_log" 2>&1
    local status=$?
    cat "$seed_log" >> "$log"
    if [[ $status -ne 0 ]]; then
      echo "=== exit status $status" >> "$log"
      verdict=FAIL
    elif ! grep -q "TEST PASSED" "$seed_log"; then
      echo "=== no TEST PASSED line" >> "$log"
      verdict=FAIL
    fi
    rm -f "$seed_log"
  done
  echo "$verdict" > "$log_dir/$name.result"
}

if [[ "${1:-}" == "--one" ]]; then
  dpi_library=$2
  shift 2
  run_one "$@"
  exit 0
fi

[[ -n "$SIM_RUN" && -x "$SIM_RUN" ]] || { echo "simulator hook not set or not executable: '$SIM_RUN'"; exit 1; }
[[ -f "$TEST_LIST" ]] || { echo "$TEST_LIST is missing"; exit 1; }
mkdir -p "$log_dir"
rm -f "$log_dir"/*.result

# DPI-C helpers, built once for every test
vltstd=$(verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
[[ -f "$vltstd/svdpi.h" ]] || { echo "svdpi.h not found under $vltstd"; exit 1; }
dpi_library=$(cd "$log_dir" && pwd)/tsh_dpi.so
gcc -O2 -shared -fPIC -I"$vltstd" -o "$dpi_library" dv/common/*.c -lz || { echo "DPI-C helpers did not build"; exit 1; }

# Parse the list
names=()
declare -A status_of reason_of
jobs_file=$log_dir/jobs.txt
: > "$jobs_file"
while read -r name top filelist seeds plusargs status reason; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  if [[ -z "$status" || ( "$status" != "pass" && "$status" != "known-fail" ) ]]; then
    echo "$TEST_LIST: bad line for $name"
    exit 1
  fi
  if [[ "$status" == "known-fail" && -z "$reason" ]]; then
    echo "$TEST_LIST: known failure $name has no reason"
    exit 1
  fi
  [[ -f "$filelist" ]] || echo "warning: $filelist of $name is missing"
  names+=("$name")
  status_of[$name]=$status
  reason_of[$name]=$reason
  printf '%s\0%s\0%s\0%s\0%s\0' "$name" "$top" "$filelist" "$seeds" "$plusargs" >> "$jobs_file"
done < "$TEST_LIST"

[[ ${#names[@]} -gt 0 ]] || { echo "no tests in $TEST_LIST"; exit 1; }

xargs -0 -n 5 -P "$JOBS" bash "$root/dv/run_tests.sh" --one "$dpi_library" < "$jobs_file"

# Verdicts
passed=0
failed=0
known=0
unexpected=0
for name in "${names[@]}"; do
  result=FAIL
  [[ -f "$log_dir/$name.result" ]] && result=$(cat "$log_dir/$name.result")
  if [[ "${status_of[$name]}" == "known-fail" ]]; then
    if [[ "$result" == "PASS" ]]; then
      echo "UNEXPECTED PASS  $name (listed as known failure: ${reason_of[$name]})"
      unexpected=$((unexpected + 1))
    else
      echo "KNOWN FAIL       $name (${reason_of[$name]})"
      known=$((known + 1))
    fi
  elif [[ "$result" == "PASS" ]]; then
    echo "PASS             $name"
    passed=$((passed + 1))
  else
    echo "FAIL             $name (log: $log_dir/$name.log)"
    failed=$((failed + 1))
  fi
done

echo "$known known failures"
[[ $unexpected -gt 0 ]] && echo "$unexpected unexpectedly passing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]

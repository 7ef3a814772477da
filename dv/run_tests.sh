#!/usr/bin/env bash
# Runs the tests of dv/tests.list in the simulator, in parallel, and prints
# the counts. A pass row passes only if every seed exits 0 and prints TEST
# PASSED. A known-fail row passes only if each seed either passes or fails
# with nothing but the failure that its row states.
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root"

BUILD_DIR=${BUILD_DIR:-build}
TEST_LIST=${TEST_LIST:-dv/tests.list}
JOBS=${JOBS:-$(nproc)}
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
SIM_RUN=${SIM_RUN:-}
log_dir=$BUILD_DIR/test

# A failing seed of a known-fail row is as stated when the test ran to its
# summary line and every error it printed is the stated failure. Where a
# bound is given, the pattern's first group is the figure held to it, on every
# error line where the group takes part and on at least one.
stated_failure() {
  local seed_log=$1 expect=$2 bound=$3
  local line message figure matched=0 figures=0

  grep -q '^checks [0-9]*, errors [0-9]*$' "$seed_log" || { echo "no summary line"; return 1; }
  while IFS= read -r line; do
    message=${line#*: }
    message=${message#*: }
    if [[ ! "$message" =~ $expect ]]; then
      echo "other error: $line"
      return 1
    fi
    figure=${BASH_REMATCH[1]:-}
    if [[ -n "$bound" && -n "$figure" ]]; then
      if ! awk -v value="$figure" -v bound="${bound:2}" -v op="${bound:0:2}" \
        'BEGIN { exit !(op == ">=" ? value >= bound : value <= bound) }'; then
        echo "figure '${figure}' not ${bound}: $line"
        return 1
      fi
      figures=$((figures + 1))
    fi
    matched=$((matched + 1))
  done < <(grep -E '^(ERROR|FATAL): ' "$seed_log")
  [[ $matched -gt 0 ]] || { echo "no error line"; return 1; }
  [[ -z "$bound" || $figures -gt 0 ]] || { echo "no error line gives the bounded figure"; return 1; }
  echo "as stated ($matched errors)"
}

# One test: all its seeds in sequence, into one log
run_one() {
  local name=$1 top=$2 filelist=$3 seeds=$4 plusargs=$5 status=$6 expect=$7 bound=$8
  local log=$log_dir/$name.log
  local verdict=PASS
  local args=()

  [[ "$plusargs" != "-" ]] && IFS=, read -r -a args <<< "$plusargs"
  [[ "$bound" == "-" ]] && bound=
  : > "$log"
  for seed in ${seeds//,/ }; do
    local seed_log=$log_dir/$name.seed$seed.tmp
    echo "=== $name seed $seed" >> "$log"
    # Frame captures of each run go to a folder of their own
    local pcap_dir=$log_dir/pcap/$name/seed$seed
    mkdir -p "$pcap_dir"
    timeout "$TEST_TIMEOUT" "$SIM_RUN" "$top" "$filelist" "$seed" "$dpi_library" "${args[@]}" \
      "+PCAP_DIR=$pcap_dir" > "$seed_log" 2>&1
    local status_code=$?
    cat "$seed_log" >> "$log"
    local seed_verdict=PASS
    if [[ $status_code -ne 0 ]]; then
      echo "=== exit status $status_code" >> "$log"
      seed_verdict=FAIL
    elif ! grep -q "TEST PASSED" "$seed_log"; then
      echo "=== no TEST PASSED line" >> "$log"
      seed_verdict=FAIL
    fi
    if [[ $seed_verdict == FAIL && "$status" == "known-fail" ]]; then
      local why
      if [[ $status_code -eq 1 ]] && why=$(stated_failure "$seed_log" "$expect" "$bound"); then
        seed_verdict=KNOWN
      fi
      echo "=== known-fail check: $why" >> "$log"
    fi
    # A row's verdict is its worst seed: FAIL, then KNOWN, then PASS
    if [[ $seed_verdict == FAIL ]]; then
      verdict=FAIL
    elif [[ $seed_verdict == KNOWN && $verdict == PASS ]]; then
      verdict=KNOWN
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

# Parse the list. A known-fail row gives, after its status, the failure it
# waits for as a quoted pattern, then an optional bound on the pattern's first
# group (>=N or <=N), then its reason.
names=()
declare -A status_of reason_of
jobs_file=$log_dir/jobs.txt
: > "$jobs_file"
while read -r name top filelist seeds plusargs status rest; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  expect=-
  bound=-
  reason=$rest
  if [[ "$status" == "known-fail" ]]; then
    if [[ ! "$rest" =~ ^\"([^\"]+)\"[[:space:]]+(([<>]=[0-9.]+)[[:space:]]+)?(.+)$ ]]; then
      echo "$TEST_LIST: known failure $name has no stated failure, or no reason"
      exit 1
    fi
    expect=${BASH_REMATCH[1]}
    bound=${BASH_REMATCH[3]:--}
    reason=${BASH_REMATCH[4]}
  elif [[ "$status" != "pass" ]]; then
    echo "$TEST_LIST: bad line for $name"
    exit 1
  fi
  [[ -f "$filelist" ]] || echo "warning: $filelist of $name is missing"
  names+=("$name")
  status_of[$name]=$status
  reason_of[$name]=$reason
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$name" "$top" "$filelist" "$seeds" "$plusargs" \
    "$status" "$expect" "$bound" >> "$jobs_file"
done < "$TEST_LIST"

[[ ${#names[@]} -gt 0 ]] || { echo "no tests in $TEST_LIST"; exit 1; }

xargs -0 -n 8 -P "$JOBS" bash "$root/dv/run_tests.sh" --one "$dpi_library" < "$jobs_file"

# Verdicts
passed=0
failed=0
known=0
unexpected=0
for name in "${names[@]}"; do
  result=FAIL
  [[ -f "$log_dir/$name.result" ]] && result=$(cat "$log_dir/$name.result")
  if [[ "${status_of[$name]}" == "known-fail" ]]; then
    case $result in
      PASS)
        echo "UNEXPECTED PASS  $name (listed as known failure: ${reason_of[$name]})"
        unexpected=$((unexpected + 1))
        ;;
      KNOWN)
        echo "KNOWN FAIL       $name (${reason_of[$name]})"
        known=$((known + 1))
        ;;
      *)
        echo "FAIL             $name (not the stated failure; log: $log_dir/$name.log)"
        failed=$((failed + 1))
        ;;
    esac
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

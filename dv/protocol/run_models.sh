#!/usr/bin/env bash
# Check the Murphi protocol models with rumur.
# Usage: run_models.sh [build-dir]   (default: build/model under the repository)

set -u

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
out=${1:-${MODEL_BUILD_DIR:-$repo/build/model}}
limit_seconds=300
models="selective_repeat context_cache"

for tool in rumur gcc timeout; do
    if ! command -v "$tool" > /dev/null; then
        echo "run_models: $tool not found" >&2
        exit 1
    fi
done
mkdir -p "$out" || exit 1

status=0
summary=""
for model in $models; do
    src=$here/$model.m
    log=$out/$model.log

    # Deadlock means no rule enabled; each model has an explicit idle rule
    # for its legal end states.
    if ! rumur --quiet --deadlock-detection stuck --pack-state off \
            --output "$out/$model.c" "$src"; then
        summary+=$(printf '%-18s %12s %10s  %s' "$model" "-" "-" "rumur failed")$'\n'
        status=1
        continue
    fi
    if ! gcc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread; then
        summary+=$(printf '%-18s %12s %10s  %s' "$model" "-" "-" "compile failed")$'\n'
        status=1
        continue
    fi

    start=$(date +%s)
    timeout "$limit_seconds" "$out/$model" > "$log" 2>&1
    rc=$?
    seconds=$(( $(date +%s) - start ))

    states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, [0-9]* rules fired.*/\1/p' "$log" | tail -n 1)
    if [ "$rc" -eq 124 ]; then
        result="FAIL: past ${limit_seconds} s"
        status=1
    elif [ "$rc" -ne 0 ]; then
        reason=$(awk '/error trace for the error/ { trace = 1; next }
                      trace && NF { sub(/^[ \t]+/, ""); print; exit }' "$log")
        [ -n "$reason" ] || reason=$(grep -m 1 -E 'not hit|failed|deadlock' "$log" | sed 's/^[[:space:]]*//')
        result="FAIL: ${reason:-exit code $rc, see $log}"
        status=1
    elif ! grep -q 'No error found' "$log" || [ -z "$states" ]; then
        result="FAIL: no verdict in $log"
        status=1
    else
        result="pass"
    fi
    summary+=$(printf '%-18s %12s %9ss  %s' "$model" "${states:--}" "$seconds" "$result")$'\n'
done

printf '\n%-18s %12s %10s  %s\n' "model" "states" "time" "result"
printf '%s' "$summary"
exit $status

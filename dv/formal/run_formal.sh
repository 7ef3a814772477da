#!/usr/bin/env bash
# SymbiYosys jobs of dv/formal: proofs and covers, or with --bugs the planted bugs of bugs.tsv.
set -uo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/../.."

BUILD_DIR=${BUILD_DIR:-build}
JOBS=${FORMAL_JOBS:-"cmpl ack resp resp_held"}
PARALLEL=${FORMAL_PARALLEL:-2}
TIMEOUT=${FORMAL_TIMEOUT:-3600}
out=$(mkdir -p "$BUILD_DIR/formal" && cd "$BUILD_DIR/formal" && pwd)

# Formal sizes, as FILE|OLD|NEW on the copy. 64 QPs keep the owed-report scan
# of the completion unit at two groups, and two bitmaps serve the harness's two
# QPs. The ACK timer macro keeps 8 of its 256 rows, which fv_ack checks are never
# passed within the depth. The completion unit's event, payload and failing-B queues
# keep 8 entries, as its harness offers at most 5 events and 8 writes, and its CQE
# writer keeps 4 bursts outstanding and 4 entries in the gather queue.
# The held-immediate pool keeps four entries, in two groups of two. One ACK
# queue slot per priority lets the ack harness owe a frame within its depth.
# An operation takes 4 steps, so the ack proof's depth of 22 holds five and
# its covers' depth of 17 four, about as many passes as the ACK unit's select
# makes before an input turns urgent. The copy lowers PASS_LIMIT to 2 so that
# the select's order is checked with urgent inputs. It must stay above TIMER_PASS_LIMIT (1), so that an expiry
# still turns urgent first and its own limit is checked, and the timer line
# changes nothing but stops the run if the RTL's value moves. Note that the
# bound of a limit plus the place in the order then holds only within the
# depth, because it rests on PASS_LIMIT covering the four other inputs.
SIZES=("rtl/tsh_pkg.sv|localparam int NUM_QP = 1024;|localparam int NUM_QP = 64;"
       "rtl/tsh_pkg.sv|localparam int NUM_BITMAPS = 64;|localparam int NUM_BITMAPS = 2;"
       "rtl/tsh_pkg.sv|localparam int HELD_ENTRIES = 256;|localparam int HELD_ENTRIES = 4;"
       "rtl/tsh_pkg.sv|localparam int ACK_QUEUE_DEPTH = 2;|localparam int ACK_QUEUE_DEPTH = 1;"
       "rtl/macros/fakeram7_256x32.sv|logic [31:0] mem [256];|logic [31:0] mem [8];"
       "rtl/macros/fakeram7_256x32.sv|mem[addr_in] <= wd_in;|mem[addr_in[2:0]] <= wd_in;"
       "rtl/macros/fakeram7_256x32.sv|rd_out <= mem[addr_in];|rd_out <= mem[addr_in[2:0]];"
       "rtl/cmpl/tsh_cmpl_events.sv|localparam int EVENT_DEPTH = 64;|localparam int EVENT_DEPTH = 8;"
       "rtl/cmpl/tsh_cmpl_events.sv|localparam int PAYLOAD_DEPTH = 56;|localparam int PAYLOAD_DEPTH = 8;"
       "rtl/cmpl/tsh_cmpl_events.sv|localparam int FAIL_PENDING_DEPTH = 148;|localparam int FAIL_PENDING_DEPTH = 8;"
       "rtl/tsh_pkg.sv|localparam int CQE_BURSTS = 80;|localparam int CQE_BURSTS = 4;"
       "rtl/cmpl/tsh_cmpl_cqe.sv|GATHER_DEPTH = 16|GATHER_DEPTH = 4"
       "rtl/ack/tsh_ack.sv|localparam int PASS_LIMIT = 4;|localparam int PASS_LIMIT = 2;"
       "rtl/ack/tsh_ack.sv|localparam int TIMER_PASS_LIMIT = 1;|localparam int TIMER_PASS_LIMIT = 1;")

# Copy of the RTL in DIR with concurrent assertions blanked (the front end does not
# read them), the package at formal sizes and, for a planted bug, FILE LINE OLD NEW applied
prepare() {
  local dir=$1 file
  rm -rf "$dir" && mkdir -p "$dir/rtl"
  for file in rtl/tsh_pkg.sv $(cat rtl/common.f rtl/macros.f rtl/cmpl/cmpl.f rtl/ack/ack.f rtl/resp/resp.f); do
    [[ -f $file ]] || { echo "formal: $file is missing"; return 1; }
    mkdir -p "$dir/$(dirname "$file")"
    perl dv/formal/strip_sva.pl < "$file" > "$dir/$file"
    echo "$dir/$file" >> "$dir/rtl.f"
  done
  for size in "${SIZES[@]}"; do
    IFS='|' read -r file old new <<< "$size"
    grep -qF "$old" "$dir/$file" || { echo "formal: no '$old' in $file"; return 1; }
    OLD=$old NEW=$new perl -pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$dir/$file"
  done
  if (( $# > 1 )); then
    bash dv/mutants/apply_mutant.sh "$dir/$2" "$3" "$4" "$5" > /dev/null || { echo "formal: '$4' not found in $2"; return 1; }
  fi
  for file in dv/formal/*.sby; do
    cp "$file" "dv/formal/fv_$(basename "$file" .sby).sv" "$dir/"
  done
}

# One job and task in DIR, with SCRIPT lines added to its front end
run_job() {
  local dir=$1 job=$2 task=$3 script=${4:-}
  if [[ -n $script ]]; then
    sed "/^async2sync/a $script" "$dir/$job.sby" > "$dir/${job}_$task.sby"
  else
    cp "$dir/$job.sby" "$dir/${job}_$task.sby"
  fi
  (cd "$dir" && TMPDIR=/tmp timeout "$TIMEOUT" sby -f "${job}_$task.sby" "$task" > "${job}_$task.log" 2>&1)
}

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found"; exit 1; }
done

# Planted bugs: each must fail its own property within the job's depth
if [[ ${1:-} == --bugs ]]; then
  [[ -f dv/formal/bugs.tsv ]] || { echo "formal: dv/formal/bugs.tsv is missing"; exit 1; }
  if [[ ${2:-} == --one ]]; then
    id=$3 job=$4 file=$5 line=$6 old=$7 new=$8 property=$9 dir=$out/bugs/$3
    prepare "$dir" "$file" "$line" "$old" "$new" > "$dir.result" || exit 0
    run_job "$dir" "$job" bmc "chformal -cover -remove; chformal -assert -remove fv_$job/t:\$assert fv_$job/$property %d"
    log=$dir/${job}_bmc.log
    # The step comes from the engine, as the trace replay can fail on some traces.
    # Only the row's own assertion is left in the model, so any failure is its own.
    model=$dir/${job}_bmc_bmc/model/design.il
    frame=$(sed -n 's/.*was asserted in frame \([0-9]*\)\..*/\1/p' "$log" | head -1)
    if [[ -n $frame && $(grep -c 'cell \$assert ' "$model") == 1 ]] && grep -q "cell \\\$assert \\\\$property\$" "$model"; then
      echo "caught in step $frame"
    elif grep -q 'DONE (PASS' "$log"; then
      echo "missed: $property holds to the job's depth"
    else
      echo "undecided: $(grep -m1 -E 'DONE|ERROR' "$log" | cut -c1-80)"
    fi > "$dir.result"
    exit 0
  fi
  rm -rf "$out/bugs" && mkdir -p "$out/bugs"
  while IFS=$'\t' read -r -a row; do
    [[ ${#row[@]} -eq 0 || ${row[0]} == \#* || ${row[0]} == id ]] || printf '%s\0' "${row[@]}"
  done < dv/formal/bugs.tsv | xargs -0 -n 7 -P "$PARALLEL" bash dv/formal/run_formal.sh --bugs --one
  failed=0 count=0
  while IFS=$'\t' read -r id job _ _ _ _ property; do
    [[ -z $id || $id == \#* || $id == id ]] && continue
    result=$(cat "$out/bugs/$id.result" 2> /dev/null || echo "no result")
    printf '%-4s %-5s %-26s %s\n' "$id" "$job" "$property" "$result"
    count=$((count + 1))
    [[ $result == caught* ]] || failed=1
  done < dv/formal/bugs.tsv
  (( count > 0 && failed == 0 )) || { echo "formal bugs: FAILED (logs in $out/bugs)"; exit 1; }
  echo "formal bugs: all $count caught"
  exit 0
fi

# Proofs and covers of every job, two at a time
prepare "$out/run" || exit 1
for job in $JOBS; do
  [[ -f dv/formal/$job.sby ]] || { echo "formal: dv/formal/$job.sby is missing"; exit 1; }
  printf '%s\n' "$job bmc" "$job cover"
done | xargs -P "$PARALLEL" -L 1 bash -c "$(declare -f run_job); TIMEOUT=$TIMEOUT run_job '$out/run' \$0 \$1"

# One line per property and cover
failed=0
printf '%-5s %-28s %-6s %-9s %s\n' job property depth result seconds
for job in $JOBS; do
  for task in bmc cover; do
    depth=$(sed -n "s/^\($task: \)\{0,1\}depth *//p" "dv/formal/$job.sby" | head -1)
    log=$out/run/${job}_$task.log
    status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$log" 2> /dev/null | tail -1)
    seconds=$(sed -n 's/.*Elapsed clock time \[H:MM:SS (secs)\]: .*(\([0-9]*\))/\1/p' "$log" 2> /dev/null | tail -1)
    kind=assert suffix=""
    [[ $task == cover ]] && kind=cover suffix=_c
    names=$(sed -n "s/^ *\([a-z_0-9]*$suffix\) : $kind (.*/\1/p" "dv/formal/fv_$job.sv")
    [[ -n $names ]] || { echo "formal: no ${kind}s in fv_$job.sv"; failed=1; }
    for name in $names; do
      if [[ $task == cover ]]; then
        step=$(sed -n "s/.*Reached cover statement in step \([0-9]*\) at fv_$job: $name\$/\1/p" "$log" | head -1)
        result=${step:+reached@$step}
      elif [[ $status == PASS ]]; then
        result=holds
      elif grep -q "Assert failed in fv_$job: $name\b" "$log"; then
        result=FAILED
      fi
      [[ -n ${result:-} ]] || { result=${status:-no-result}; failed=1; }
      [[ $result == FAILED ]] && failed=1
      printf '%-5s %-28s %-6s %-9s %s\n' "$job" "$name" "$depth" "$result" "${seconds:--}"
      result=""
    done
    [[ $status == PASS ]] || failed=1
  done
done
(( failed == 0 )) || { echo "formal: FAILED (logs in $out/run)"; exit 1; }
echo "formal: every property holds to its depth and every cover is reached"

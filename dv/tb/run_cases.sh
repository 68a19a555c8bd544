#!/usr/bin/env bash
# Harness case runner
#   dv/tb/run_cases.sh NAME HARNESS PROGRAM_DIR LOG_DIR SPEC...
# A spec is test/program/seed[/+knob=value...]. CASE_JOBS cases run at a time. KNOWN_ISSUE_CASES
# holds one line per expected problem of a known-issue case, the spec and then the problem text,
# where * stands for the figure that the run reached.
# The specs of LONG_CASES start first, in that order, and every case keeps its number in the list.
set -uo pipefail

name=$1
harness=$2
program_dir=$3
log_dir=$4
shift 4
jobs=${CASE_JOBS:-1}
[[ $jobs -ge 1 ]] || jobs=1
long=" ${LONG_CASES:-} "
total=$#

# Read the expected problems of each known-issue case
declare -A expected
while read -r spec problem; do
  [[ -z $spec ]] && continue
  if [[ -z $problem ]]; then
    echo "$name: KNOWN_ISSUE_CASES names $spec without its expected problem" >&2
    exit 1
  fi
  expected[$spec]+="${expected[$spec]:+$'\n'}$problem"
done <<< "${KNOWN_ISSUE_CASES:-}"

mkdir -p "$log_dir"
rm -f "$log_dir/$name"-[0-9]*.log "$log_dir/$name"-[0-9]*.result

# Share the job slots of a parallel make: a case started beside others first takes a slot from
# its job server and gives it back when it ends. The slot is polled, not awaited, because when
# several runners hold every slot only the end of one of their own cases frees the next.
job_server=$(grep -oE 'jobserver-auth=fifo:[^ ]+' <<< "${MAKEFLAGS:-}" | cut -d: -f2- || true)
[[ -p $job_server ]] && exec 3<> "$job_server" || job_server=""

# Print why a known-issue run did not fail with exactly its expected problems, or nothing
# A run stopped by a check never reaches the checks of its end, so it never counts as known.
known_mismatch() {
  local log=$1 status=$2 problems=$3 verdicts found line matched i want=() have=()
  if [[ $status -ne 1 ]]; then
    echo "exit status $status instead of a FAIL verdict"
    return
  fi
  verdicts=$(grep -c -E '^(PASS|FAIL) ' "$log")
  if [[ $verdicts -ne 1 ]]; then
    echo "$verdicts verdict lines instead of one"
    return
  fi
  if grep -q -E '^FAIL .*, failed at cycle [0-9]+ \[' "$log"; then
    echo "stopped by a check: $(grep -E '^FAIL ' "$log" | sed -E 's/.*, failed at cycle/failed at cycle/')"
    return
  fi
  if grep -q -E '^%(Error|Fatal|Warning)' "$log"; then
    echo "simulator message: $(grep -m 1 -E '^%(Error|Fatal|Warning)' "$log")"
    return
  fi
  # Pair every problem line with one expected pattern, in which * stands for the figure reached
  mapfile -t want <<< "$problems"
  mapfile -t have < <(sed -n 's/^  problem: //p' "$log")
  matched=$([[ ${#have[@]} -eq ${#want[@]} ]] && echo yes)
  for line in "${have[@]}"; do
    [[ -n $matched ]] || break
    matched=""
    for i in "${!want[@]}"; do
      # shellcheck disable=SC2053
      if [[ $line == ${want[i]} ]]; then
        unset 'want[i]'
        matched=yes
        break
      fi
    done
  done
  if [[ -z $matched ]]; then
    found=$(printf '%s; ' "${have[@]}")
    echo "problems differ from the expected ones, found: ${found%; }"
  fi
}

# Run one case and print its report in one write, so that parallel reports do not interleave
run_case() {
  local index=$1 spec=$2 test program seed extra log result start report status=0 mismatch=""
  IFS=/ read -r test program seed extra <<< "$spec"
  log=$log_dir/$name-$index-$test-$program-$seed.log
  start=$(date +%s)
  "$harness" +test="$test" +program="$program_dir/$program" +seed="$seed" ${extra//\// } \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1 || status=$?
  if [[ -z ${expected[$spec]+listed} ]]; then
    result=$([[ $status -eq 0 ]] && echo passed || echo failed)
  elif [[ $status -eq 0 ]]; then
    result=unlisted
  else
    mismatch=$(known_mismatch "$log" "$status" "${expected[$spec]}")
    result=$([[ -z $mismatch ]] && echo known || echo failed)
  fi
  report="$name: [$index/$total] $test on $program, seed $seed ${extra//\// } ($(($(date +%s) - start)) s)"$'\n'
  if grep -q -E '^(PASS|FAIL) ' "$log"; then
    report+=$(grep -A2 -E '^(PASS|FAIL) ' "$log")$'\n'
  else
    report+="FAIL $test $program seed $seed: no verdict, see $log"$'\n'
    report+=$(tail -n 5 "$log")$'\n'
  fi
  [[ $result == known ]] && report+="$name: $spec fails as a known issue, with exactly its expected problems"$'\n'
  [[ -n $mismatch ]] && report+="$name: $spec is a known issue but FAILED otherwise: $mismatch"$'\n'
  [[ $result == unlisted ]] &&
    report+="$name: $spec passes but is listed in KNOWN_ISSUE_CASES, so its entry and README line must go"$'\n'
  printf '%s' "$report"
  echo "$result $spec" > "$log_dir/$name-$index.result"
}

# Order the cases, the long ones first in the order of LONG_CASES
specs=("$@")
order=()
for spec in ${LONG_CASES:-}; do
  for index in "${!specs[@]}"; do
    [[ ${specs[index]} == "$spec" ]] && order+=("$index")
  done
done
for index in "${!specs[@]}"; do
  [[ $long == *" ${specs[index]} "* ]] || order+=("$index")
done

# Start the cases, at most CASE_JOBS at a time
echo "$name: $total cases, $jobs at a time, logs in $log_dir"
started=$(date +%s)
for position in "${order[@]}"; do
  index=$((position + 1))
  spec=${specs[position]}
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  token=""
  # A read that times out keeps what it has read, so a slot that arrives as the time runs out is
  # taken, not lost.
  while [[ -n $job_server && $(jobs -rp | wc -l) -gt 0 ]]; do
    read -r -t 0.2 -n 1 token <&3 || true
    [[ -z $token ]] || break
  done
  if [[ -n $token ]]; then
    { run_case "$index" "$spec"; printf '%s' "$token" >&3; } &
  else
    run_case "$index" "$spec" &
  fi
done
wait

# Count the results, and fail any case that left none
passed=0
failed=0
known_count=0
unlisted=""
failures=""
for index in $(seq 1 "$total"); do
  result_file=$log_dir/$name-$index.result
  if [[ ! -f $result_file ]]; then
    failed=$((failed + 1))
    failures+=" case$index"
    continue
  fi
  read -r result spec < "$result_file"
  rm -f "$result_file"
  case $result in
    passed) passed=$((passed + 1)) ;;
    known) known_count=$((known_count + 1)) ;;
    unlisted) passed=$((passed + 1)); unlisted+=" $spec" ;;
    *) failed=$((failed + 1)); failures+=" $spec" ;;
  esac
done
[[ -n $failures ]] && echo "$name: failed:$failures"
[[ -n $unlisted ]] && echo "$name: known issues that passed:$unlisted"
echo "$name: $passed passed, $failed failed, $known_count known issues in $(($(date +%s) - started)) s"
[[ $failed -eq 0 ]]

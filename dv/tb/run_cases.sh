#!/usr/bin/env bash
# Harness case runner
#   dv/tb/run_cases.sh NAME HARNESS PROGRAM_DIR LOG_DIR SPEC...
# A spec is test/program/seed[/+knob=value...]. CASE_JOBS cases run at a time, and
# KNOWN_ISSUE_CASES lists the specs whose failure is reported without failing the run. The specs
# of LONG_CASES start first, in that order, and every case keeps its number in the list.
set -uo pipefail

name=$1
harness=$2
program_dir=$3
log_dir=$4
shift 4
jobs=${CASE_JOBS:-1}
[[ $jobs -ge 1 ]] || jobs=1
known=" ${KNOWN_ISSUE_CASES:-} "
long=" ${LONG_CASES:-} "
total=$#

mkdir -p "$log_dir"
rm -f "$log_dir/$name"-[0-9]*.log "$log_dir/$name"-[0-9]*.result

# Share the job slots of a parallel make: a case started beside others first takes a slot from
# its job server and gives it back when it ends. The slot is polled, not awaited, because when
# several runners hold every slot only the end of one of their own cases frees the next.
job_server=$(grep -oE 'jobserver-auth=fifo:[^ ]+' <<< "${MAKEFLAGS:-}" | cut -d: -f2- || true)
[[ -p $job_server ]] && exec 3<> "$job_server" || job_server=""

# Run one case and print its report in one write, so that parallel reports do not interleave
run_case() {
  local index=$1 spec=$2 test program seed extra log result start report
  IFS=/ read -r test program seed extra <<< "$spec"
  log=$log_dir/$name-$index-$test-$program-$seed.log
  start=$(date +%s)
  if "$harness" +test="$test" +program="$program_dir/$program" +seed="$seed" ${extra//\// } \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1; then
    result=passed
  elif [[ $known == *" $spec "* ]]; then
    result=known
  else
    result=failed
  fi
  report="$name: [$index/$total] $test on $program, seed $seed ${extra//\// } ($(($(date +%s) - start)) s)"$'\n'
  if grep -q -E '^(PASS|FAIL) ' "$log"; then
    report+=$(grep -A2 -E '^(PASS|FAIL) ' "$log")$'\n'
  else
    report+="FAIL $test $program seed $seed: no verdict, see $log"$'\n'
    report+=$(tail -n 5 "$log")$'\n'
  fi
  [[ $result == known ]] && report+="$name: $spec fails as a known issue"$'\n'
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
    *) failed=$((failed + 1)); failures+=" $spec" ;;
  esac
done
[[ -n $failures ]] && echo "$name: failed:$failures"
echo "$name: $passed passed, $failed failed, $known_count known issues in $(($(date +%s) - started)) s"
[[ $failed -eq 0 ]]

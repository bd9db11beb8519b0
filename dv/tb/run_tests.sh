#!/usr/bin/env bash
# Run the top-level test list
#
# Usage: run_tests.sh [LIST] [NAME_FILTER]
# Each list line is "name build seed", with build large or small. It may go on
# with "harness: verilator" or "harness: simulator" for a run that belongs to
# one harness build only, which TB_HARNESS names (every line runs when it is
# unset), and may end in "known: <reason>" for a listed known issue. A known
# test still runs and its result is printed, but it is counted apart from the
# others. TB_JOBS sets the number of tests run at once (2 by default). With
# TB_COVER_DIR set, a coverage build leaves the counts of each test there.
# TB_LOGS names the log folder (TB_BUILD/logs by default); runs that share one
# harness at the same time must each have their own.

set -u
list=${1:-dv/tests/tests.txt}
filter=${2:-}
build_dir=${TB_BUILD:-build/tb}
harness=${TB_HARNESS:-}
jobs=${TB_JOBS:-2}
cover_dir=${TB_COVER_DIR:-}
logs=${TB_LOGS:-$build_dir/logs}
results="$logs/results"
mkdir -p "$logs"
rm -rf "$results"
mkdir -p "$results"

# Start the coverage counts afresh
if [[ -n "$cover_dir" ]]; then
  rm -rf "$cover_dir"
  mkdir -p "$cover_dir"
fi

# Read the list
names=()
builds=()
seeds=()
reasons=()
line_number=0
other_harness=0
while IFS= read -r line || [[ -n "$line" ]]; do
  line_number=$((line_number + 1))
  [[ -z "${line//[[:space:]]/}" || "$line" =~ ^[[:space:]]*# ]] && continue
  read -r name build seed rest <<<"$line"
  [[ -n "$filter" && "$name" != *$filter* ]] && continue
  reason=""
  malformed=0
  [[ -z "${seed:-}" ]] && malformed=1

  # Keep a line of one harness only on that harness
  if [[ "${rest:-}" =~ ^harness:[[:space:]]*([a-z]+)[[:space:]]*(.*)$ ]]; then
    only=${BASH_REMATCH[1]}
    rest=${BASH_REMATCH[2]}
    if [[ "$only" != verilator && "$only" != simulator ]]; then
      malformed=1
    elif [[ -n "$harness" && "$only" != "$harness" ]]; then
      other_harness=$((other_harness + 1))
      continue
    fi
  fi
  if [[ -n "${rest:-}" ]]; then
    if [[ "$rest" =~ ^known:[[:space:]]*([^[:space:]].*)$ ]]; then
      reason=${BASH_REMATCH[1]}
    else
      malformed=1
    fi
  fi
  if (( malformed )); then
    # A malformed line counts as a failed test rather than vanishing
    echo "$list:$line_number: malformed line: $line" >&2
    seed=malformed
  fi
  names+=("$name")
  builds+=("${build:-none}")
  seeds+=("$seed")
  reasons+=("$reason")
done <"$list"

# Run one test and leave "status seconds summary" in its result file
run_one() {
  local index=$1
  local name=${names[$index]} build=${builds[$index]} seed=${seeds[$index]}
  local log="$logs/${name}_${build}_${seed}.log"
  local binary="$build_dir/$build/tb"
  local start status summary
  local extra=()
  [[ -n "$cover_dir" ]] && extra+=("+verilator+coverage+file+$cover_dir/${name}_${build}_${seed}.dat")
  start=$(date +%s)
  if [[ "$seed" == malformed ]]; then
    echo "malformed line in $list" >"$log"
    status=1
  elif [[ ! -x "$binary" ]]; then
    echo "no testbench binary $binary" >"$log"
    status=1
  else
    "$binary" --test "$name" --seed "$seed" "${extra[@]+"${extra[@]}"}" >"$log" 2>&1
    status=$?
  fi
  summary=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
  # A zero exit status without a PASS line is not a pass
  [[ $status -eq 0 && "$summary" != PASS* ]] && status=1
  [[ -z "$summary" ]] && summary="no summary line ($(tail -n 1 "$log" | cut -c1-80)), see $log"
  printf '%d %d %s\n' "$status" "$(( $(date +%s) - start ))" "$summary" \
    >"$results/$index"
}

# Print one finished test
report() {
  local index=$1 status seconds summary result
  read -r status seconds summary <"$results/$index"
  if [[ -n "${reasons[$index]}" ]]; then
    result=$([[ $status -eq 0 ]] && echo "KPASS" || echo "KFAIL")
  else
    result=$([[ $status -eq 0 ]] && echo "PASS" || echo "FAIL")
  fi
  printf '%-5s %-28s %-5s seed %-6s %4ss  %s\n' "$result" "${names[$index]}" "${builds[$index]}" \
    "${seeds[$index]}" "$seconds" "$summary"
}

# Run the tests, TB_JOBS at a time, printing each as it ends
total=${#names[@]}
echo "running $total tests, $jobs at a time, logs in $logs"
(( other_harness > 0 )) && echo "skipping $other_harness lines that belong to another harness"
running=()
next=0
reported=0
declare -A shown=()
while (( reported < total )); do
  while (( next < total && ${#running[@]} < jobs )); do
    run_one "$next" &
    running+=("$!:$next")
    next=$((next + 1))
  done
  wait -n 2>/dev/null || true
  still=()
  for entry in "${running[@]}"; do
    pid=${entry%%:*}
    index=${entry##*:}
    if kill -0 "$pid" 2>/dev/null; then
      still+=("$entry")
    else
      wait "$pid" 2>/dev/null
      if [[ -z "${shown[$index]:-}" ]]; then
        shown[$index]=1
        report "$index"
        reported=$((reported + 1))
      fi
    fi
  done
  running=("${still[@]+"${still[@]}"}")
done

# Count the results in list order
passed=0
failed=0
known_failing=0
failures=()
known_failures=()
known_passes=()
for (( index = 0; index < total; ++index )); do
  read -r status _ <"$results/$index"
  label="${names[$index]} ${builds[$index]} ${seeds[$index]}"
  if [[ -n "${reasons[$index]}" ]]; then
    if [[ $status -eq 0 ]]; then
      known_passes+=("$label")
    else
      known_failing=$((known_failing + 1))
      known_failures+=("$label: ${reasons[$index]}")
    fi
  elif [[ $status -eq 0 ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$label")
  fi
done

for entry in "${known_failures[@]+"${known_failures[@]}"}"; do echo "known failing: $entry"; done
for entry in "${known_passes[@]+"${known_passes[@]}"}"; do echo "known issue now passes, remove its marker: $entry"; done
for entry in "${failures[@]+"${failures[@]}"}"; do echo "failed: $entry"; done
echo "$passed passed, $failed failed"
(( known_failing > 0 )) && echo "$known_failing known failing"
[[ $failed -eq 0 ]]

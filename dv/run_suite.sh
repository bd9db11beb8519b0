#!/usr/bin/env bash
# Run test targets and count their tests
#
# Usage: run_suite.sh TARGET[:N]...
# Every target must end its output with a line "N passed, N failed". A target
# counts as one test (a unit testbench, a proof or a self-test), or as N tests
# when it is named TARGET:N, with one such line per test. A target named
# TARGET:runs is a list of top-level runs and counts the runs of its last
# line. A target that fails without a result line counts every test of it as
# failed. SUITE_JOBS targets run at once (1 by default), and the output of each
# is printed when it ends.

set -u
jobs=${SUITE_JOBS:-1}
logs=$(mktemp -d)
trap 'rm -rf "$logs"' EXIT

result_line='^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed'

# Run one target into its log and leave its exit status beside it
run_target() {
  local index=$1 target=$2
  make --no-print-directory "$target" >"$logs/$index.log" 2>&1
  echo $? >"$logs/$index.status"
}

# Count the tests of one finished target: prints "passed failed"
count_tests() {
  local log=$1 status=$2 kind=$3
  local line passed failed
  if [[ $kind == runs ]]; then
    line=$(grep -E "$result_line" "$log" | tail -n 1)
    if [[ -z "$line" ]]; then
      echo "0 1"
      return
    fi
    read -r passed failed <<<"$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2 \3/' <<<"$line")"
    [[ $status -ne 0 && $failed -eq 0 ]] && failed=1
    echo "$passed $failed"
    return
  fi

  # One result line per test; a missing line fails every test of the target.
  # A target of one test may end in a line of its own name.
  local expected=$kind pattern='^[0-9]+ passed, [0-9]+ failed' lines
  [[ $expected -eq 1 ]] && pattern=$result_line
  mapfile -t lines < <(grep -E "$pattern" "$log" | tail -n "$expected")
  if [[ ${#lines[@]} -ne $expected ]]; then
    echo "0 $expected"
    return
  fi
  passed=0
  failed=0
  for line in "${lines[@]}"; do
    if [[ $line =~ (^|\ )[0-9]+\ passed,\ 0\ failed ]]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  done
  if [[ $status -ne 0 && $failed -eq 0 ]]; then
    passed=$((passed - 1))
    failed=1
  fi
  echo "$passed $failed"
}

# Start the targets, SUITE_JOBS at a time
targets=()
kinds=()
for argument in "$@"; do
  target=${argument%%:*}
  kind=1
  [[ $argument == *:* ]] && kind=${argument#*:}
  targets+=("$target")
  kinds+=("$kind")
done

echo "running ${#targets[@]} test targets, $jobs at a time"
total_passed=0
total_failed=0
broken=()
declare -A pids=()
next=0
done_count=0
while (( done_count < ${#targets[@]} )); do
  while (( next < ${#targets[@]} && ${#pids[@]} < jobs )); do
    echo "== ${targets[$next]}: started"
    run_target "$next" "${targets[$next]}" &
    pids[$next]=$!
    next=$((next + 1))
  done
  wait -n 2>/dev/null || true

  # Report every target that has ended
  for index in "${!pids[@]}"; do
    kill -0 "${pids[$index]}" 2>/dev/null && continue
    wait "${pids[$index]}" 2>/dev/null
    unset "pids[$index]"
    done_count=$((done_count + 1))
    target=${targets[$index]}
    echo "== $target"
    cat "$logs/$index.log"
    status=$(cat "$logs/$index.status" 2>/dev/null || echo 1)
    read -r passed failed <<<"$(count_tests "$logs/$index.log" "$status" "${kinds[$index]}")"
    echo "== $target: exit status $status, $passed passed, $failed failed"
    total_passed=$((total_passed + passed))
    total_failed=$((total_failed + failed))
    [[ $failed -ne 0 ]] && broken+=("$target")
  done
done

for target in "${broken[@]+"${broken[@]}"}"; do echo "failing target: $target"; done
echo "$total_passed passed, $total_failed failed"
[[ $total_failed -eq 0 ]]

#!/usr/bin/env bash
# Run test targets and add up their results
#
# Each target must end its output with a line "N passed, N failed". A target
# that fails without that line, or prints no such line, counts as one failure.

set -u
total_passed=0
total_failed=0
broken=()

for target in "$@"; do
  echo "== $target"
  log=$(mktemp)
  make --no-print-directory "$target" 2>&1 | tee "$log"
  status=${PIPESTATUS[0]}
  line=$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  rm -f "$log"
  if [[ -z "$line" ]]; then
    echo "== $target: no result line, exit status $status"
    total_failed=$((total_failed + 1))
    broken+=("$target")
    continue
  fi
  counts=$(echo "$line" | sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2 \3/')
  read -r passed failed <<<"$counts"
  if [[ $status -ne 0 && $failed -eq 0 ]]; then
    echo "== $target: exit status $status with no failed test"
    failed=1
  fi
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  [[ $failed -ne 0 ]] && broken+=("$target")
done

for target in "${broken[@]}"; do echo "failing target: $target"; done
echo "$total_passed passed, $total_failed failed"
[[ $total_failed -eq 0 ]]

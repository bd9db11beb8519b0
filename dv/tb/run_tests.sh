#!/usr/bin/env bash
# Run the top-level test list
#
# Usage: run_tests.sh [LIST] [NAME_FILTER]
# Each list line is "name build seed"; build is large or small.

set -u
list=${1:-dv/tests/tests.txt}
filter=${2:-}
build_dir=${TB_BUILD:-build/tb}
logs="$build_dir/logs"
mkdir -p "$logs"

passed=0
failed=0
failures=()
while read -r name build seed extra; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  [[ -n "$filter" && "$name" != *$filter* ]] && continue
  log="$logs/${name}_${build}_${seed}.log"
  start=$(date +%s)
  if "$build_dir/$build/tb" --test "$name" --seed "$seed" >"$log" 2>&1; then
    result=PASS
    passed=$((passed + 1))
  else
    result=FAIL
    failed=$((failed + 1))
    failures+=("$name $build $seed")
  fi
  summary=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
  printf '%-4s %-28s %-5s seed %-6s %4ss  %s\n' "$result" "$name" "$build" "$seed" "$(( $(date +%s) - start ))" \
    "${summary:-no summary line, see $log}"
done <"$list"

for failure in "${failures[@]}"; do echo "failed: $failure"; done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

#!/usr/bin/env bash
# Run mutants against their tests
#
# Usage: run.sh [--ci] [--record] [--rev REV] [--jobs N] [ID...]
#
# Every row of mutants.tsv is a deliberate test bug. Each selected row is
# applied to its own copy of the tracked files under MUTANT_BUILD and the row's
# test is run there. The copy holds the work tree's tracked files, or the
# files of commit REV with --rev. With --ci only rows whose test is listed in
# CI_TESTS run. With --record the status column of the table is rewritten for
# the rows run.

set -uo pipefail

# Tests whose unit has joined CI, once its own tests pass
CI_TESTS=("make test-ecc" "make test-sched" "make test-wq" "make test-phy-if"
  "make test-scrub" "make test-recovery" "make test-rh" "make test-fe-fifo"
  "top:backpressure" "top:bursts_all" "top:decerr" "top:ecc_dead_device" "top:ecc_double_bit"
  "top:ecc_single_bit" "top:map_hash" "top:random_mix" "top:registers" "top:strobes"
  "top:idle_status_reads" "top:scrub_corrects" "top:adr_full_queue"
  "top:iso_queue_full")

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
repo=$(git -C "$here" rev-parse --show-toplevel)
table="$here/mutants.tsv"
build=${MUTANT_BUILD:-$repo/build/mutants}
jobs=${MUTANT_JOBS:-4}
min_timeout=${MUTANT_MIN_TIMEOUT:-300}
timeout_scale=${MUTANT_TIMEOUT_SCALE:-4}
base_timeout=${MUTANT_BASE_TIMEOUT:-3600}

ci=0
record=0
rev=
wanted=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --ci) ci=1; shift ;;
    --record) record=1; shift ;;
    --jobs) jobs=$2; shift 2 ;;
    --rev) rev=$2; shift 2 ;;
    -*) echo "mutants: unknown option $1" >&2; exit 2 ;;
    *) wanted+=("$1"); shift ;;
  esac
done
[[ $jobs -gt $(nproc) ]] && jobs=$(nproc)

# Select the rows to run
mkdir -p "$build"
build=$(cd "$build" && pwd)
rows="$build/rows.tsv"
awk -F'\t' '!/^#/ && $1 != "id"' "$table" >"$rows"
selected=()
while IFS=$'\t' read -r id _ _ _ _ _ _ _ test status; do
  if [[ ${#wanted[@]} -gt 0 && ! " ${wanted[*]} " =~ " $id " ]]; then
    continue
  fi
  if [[ $ci -eq 1 && ! " ${CI_TESTS[*]-} " =~ " $test " ]]; then
    continue
  fi
  case "$status" in
    equivalent* | waived*)
      echo "mutants: $id skipped, $status"
      continue
      ;;
  esac
  selected+=("$id")
done <"$rows"

if [[ $ci -eq 1 ]]; then
  echo "mutants: CI tests: ${CI_TESTS[*]:-none yet}"
fi
if [[ ${#selected[@]} -eq 0 ]]; then
  echo "mutants: no row selected"
  echo "0 passed, 0 failed"
  [[ $ci -eq 1 || ${#wanted[@]} -eq 0 ]]
  exit
fi
echo "mutants: ${#selected[@]} rows, $jobs at a time, copies in $build"

field() {
  awk -F'\t' -v id="$1" -v column="$2" '$1 == id {print $column}' "$rows"
}

# Copy the tracked files once
base="$build/base"
rm -rf "$base" "$build/run" "$build/baseline" "$build/results"
mkdir -p "$base" "$build/run" "$build/baseline" "$build/results"
if [[ -n "$rev" ]]; then
  git -C "$repo" archive "$rev" | tar -x -C "$base" || exit 1
  echo "mutants: copied the files of $(git -C "$repo" rev-parse --short "$rev")"
else
  git -C "$repo" ls-files -z | (cd "$repo" && tar --null -T - -c) | tar -x -C "$base" || exit 1
  echo "mutants: copied $(git -C "$repo" ls-files | wc -l) tracked files from the work tree"
fi

slug() {
  tr -c 'A-Za-z0-9_\n' '_' <<<"$1"
}

# Run a row's test in a copy: prints the exit status, the log is in $2/test.log.
# A top-level test uses the harness built in $4 when it is given.
run_test() {
  local test=$1 dir=$2 limit=$3 harness=${4:-}
  local status
  if [[ $test == make\ * ]]; then
    (cd "$dir" && timeout "$limit" make --no-print-directory ${test#make } BUILD="$dir/build") \
      >"$dir/test.log" 2>&1
    status=$?
  elif [[ $test == top:* ]]; then
    local name=${test#top:}
    awk -v name="$name" '$1 == name' "$dir/dv/tests/tests.txt" >"$dir/test_list.txt"
    if [[ ! -s "$dir/test_list.txt" ]]; then
      echo "no test $name in dv/tests/tests.txt" >"$dir/test.log"
      echo 127
      return
    fi
    if [[ -z "$harness" ]]; then
      harness=$dir/build/tb-sim
      if ! (cd "$dir" && timeout "$limit" make --no-print-directory tb-build-sim BUILD="$dir/build" TB_JOBS=1) \
        >"$dir/build.log" 2>&1; then
        echo 200
        return
      fi
    fi
    (cd "$dir" && TB_BUILD="$harness" TB_LOGS="$dir/logs" timeout "$limit" dv/tb/run_tests.sh "$dir/test_list.txt") \
      >"$dir/test.log" 2>&1
    status=$?
  else
    echo "unknown test form: $test" >"$dir/test.log"
    status=127
  fi
  echo "$status"
}

# Judge a finished test from its exit status and its result line
verdict() {
  local status=$1 log=$2
  local line
  line=$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -n 1)
  if [[ $status -eq 124 ]]; then
    echo "timeout"
  elif [[ $status -eq 200 ]]; then
    echo "no build"
  elif [[ -z "$line" ]]; then
    echo "no result"
  elif [[ $status -eq 0 && "$line" =~ (^|[^0-9])0\ failed ]]; then
    echo "pass"
  else
    echo "fail"
  fi
}

# Build the unmutated harness once for the baselines of the top-level tests
declare -A base_ok base_seconds
tests=$(for id in "${selected[@]}"; do field "$id" 9; done | sort -u)
harness=
harness_seconds=0
if grep -q '^top:' <<<"$tests"; then
  harness=$build/baseline/harness
  cp -a "$base" "$harness"
  start=$(date +%s)
  if (cd "$harness" && make --no-print-directory tb-build-sim BUILD="$harness/build" TB_JOBS="$jobs") \
    >"$harness/build.log" 2>&1; then
    harness_seconds=$(( $(date +%s) - start ))
    echo "mutants: baseline harness built in ${harness_seconds}s"
    harness=$harness/build/tb-sim
  else
    echo "mutants: the baseline harness does not build (log in $harness/build.log)"
    harness=$harness/none
  fi
fi

# Run each distinct test once without a mutant
while read -r test; do
  dir="$build/baseline/$(slug "$test")"
  (
    cp -a "$base" "$dir"
    start=$(date +%s)
    status=$(run_test "$test" "$dir" "$base_timeout" "$harness")
    result=$(verdict "$status" "$dir/test.log")
    echo "$(( $(date +%s) - start )) $result" >"$dir.result"
  ) &
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
done <<<"$tests"
wait
while read -r test; do
  dir="$build/baseline/$(slug "$test")"
  read -r seconds result <"$dir.result"
  # A row's time limit covers its own harness build as well, on one job
  [[ $test == top:* ]] && seconds=$((seconds + harness_seconds * jobs))
  base_seconds[$test]=$seconds
  if [[ $result == pass ]]; then
    base_ok[$test]=1
    echo "mutants: baseline $test passes in ${seconds}s"
  else
    base_ok[$test]=0
    echo "mutants: baseline $test gives '$result' without a mutant, its rows cannot run (log in $dir)"
    tail -n 20 "$dir/test.log" | sed 's/^/mutants:   /'
  fi
done <<<"$tests"

# Apply one row to its copy and run its test
run_row() {
  local id=$1
  local file line unit old new test dir actual count status result limit start
  file=$(field "$id" 2)
  line=$(field "$id" 3)
  unit=$(field "$id" 4)
  old=$(field "$id" 7)
  new=$(field "$id" 8)
  test=$(field "$id" 9)
  dir="$build/run/$id"
  start=$(date +%s)

  finish() {
    echo "$1" >"$build/results/$id"
    printf 'mutants: %-4s %-13s %4ss  %s:%s  %s\n' "$id" "$1" "$(( $(date +%s) - start ))" "$file" "$line" "$2"

    # Keep only the logs of a killed row, so a whole run fits a small disk
    if [[ $1 == killed ]]; then
      find "$dir" -mindepth 1 -maxdepth 1 ! -name '*.log' -exec rm -rf {} +
    fi
  }

  if [[ ${base_ok[$test]} -ne 1 ]]; then
    finish "could not run" "$test fails without a mutant"
    return
  fi
  cp -a "$base" "$dir"

  # Find the old text, on its line or moved
  if [[ ! -f "$dir/$file" ]]; then
    finish "stale" "file is gone"
    return
  fi
  actual=$(sed -n "${line}p" "$dir/$file")
  if [[ "$actual" != "$old" ]]; then
    count=$(grep -cxF -- "$old" "$dir/$file")
    if [[ $count -ne 1 ]]; then
      finish "stale" "old text found $count times, not on line $line"
      return
    fi
    line=$(grep -nxF -- "$old" "$dir/$file" | cut -d: -f1)
    echo "mutants: $id old text moved to line $line"
  fi

  # Apply the replacement
  NEW_TEXT="$new" awk -v number="$line" 'NR == number {print ENVIRON["NEW_TEXT"]; next} {print}' \
    "$dir/$file" >"$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"
  if [[ "$(sed -n "${line}p" "$dir/$file")" != "$new" ]]; then
    finish "could not run" "replacement not applied"
    return
  fi

  # Elaborate the mutated unit before the test
  local sources=(rtl/qz_pkg.sv rtl/qz_ecc_pkg.sv)
  sources+=($(cd "$dir" && ls rtl/qz_*.sv | grep -vE '^rtl/(qz_pkg|qz_ecc_pkg)\.sv$') $(cd "$dir" && ls rtl/models/*.sv))
  if ! (cd "$dir" && slang -q --top "$unit" "${sources[@]}") >"$dir/elab.log" 2>&1; then
    if (cd "$base" && slang -q --top "$unit" "${sources[@]}") >/dev/null 2>&1; then
      finish "no build" "mutated unit does not elaborate (see $dir/elab.log)"
      return
    fi
  fi

  # Run the test with a wall-clock limit
  limit=${base_seconds[$test]}
  limit=$((limit * timeout_scale))
  [[ $limit -lt $min_timeout ]] && limit=$min_timeout
  status=$(run_test "$test" "$dir" "$limit")
  result=$(verdict "$status" "$dir/test.log")
  case "$result" in
    fail) finish "killed" "$test" ;;
    pass) finish "survived" "$test" ;;
    timeout) finish "timeout" "$test ran past ${limit}s" ;;
    "no build") finish "no build" "$test did not build (see $dir/build.log)" ;;
    *) finish "could not run" "$test exit status $status with no result line (see $dir/test.log)" ;;
  esac
}

for id in "${selected[@]}"; do
  run_row "$id" &
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
done
wait

# Sum up
killed=0
failed=0
for id in "${selected[@]}"; do
  result=$(cat "$build/results/$id" 2>/dev/null || echo "could not run")
  if [[ $result == killed ]]; then
    killed=$((killed + 1))
  else
    failed=$((failed + 1))
    echo "mutants: $id $result"
  fi
done

# Write the results into the status column, leaving rows that could not run as they were
if [[ $record -eq 1 ]]; then
  awk -F'\t' -v OFS='\t' -v results="$build/results" '
    /^#/ || $1 == "id" {print; next}
    {
      file = results "/" $1
      if ((getline result <file) > 0 && result != "could not run") $10 = result
      close(file)
      print
    }' "$table" >"$build/mutants.tsv.new" && cp "$build/mutants.tsv.new" "$table"
  echo "mutants: status column written"
fi

echo "$killed passed, $failed failed"
[[ $failed -eq 0 ]]

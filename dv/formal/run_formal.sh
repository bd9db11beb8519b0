#!/usr/bin/env bash
# Run the formal jobs of a job list and report each result
#
# Usage: run_formal.sh [--jobs N] [--build DIR] [--timeout S] LIST
# A list line is: job file, task, then optionally "known: <reason>". A job
# passes only when the proof tool reports PASS for its task. A failure, an
# engine that gives up, a crash or a time-out fails the run. A known job that
# fails with a counterexample is reported as KFAIL, one that passes as KPASS,
# and both are left out of the count.

set -u
jobs=2
build=build/formal
limit=300
while [[ $# -gt 1 ]]; do
  case $1 in
    --jobs) jobs=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --timeout) limit=$2; shift 2 ;;
    *) echo "run_formal: unknown option $1"; exit 2 ;;
  esac
done
list=${1:?job list}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

if ! command -v sby >/dev/null || ! command -v yosys >/dev/null; then
  echo "run_formal: the proof tools are not on the path"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run one job in the background and leave its result in a file
run_job() {
  local job=$1 task=$2 name=$3
  local dir=$build/$name start end status rc
  rm -rf "$dir"
  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f "$job" "$task" -d "$dir" >"$build/$name.log" 2>&1)
  rc=$?
  end=$(date +%s)
  status=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
  [[ -n "$status" ]] || status=ERROR
  [[ $rc -ne 124 ]] || status=TIMEOUT
  echo "$status $((end - start))" >"$build/$name.result"
}

# Describe a job by its mode and depth
job_kind() {
  local job=$1 task=$2 mode depth
  mode=$(grep -E "^($task: )?mode " "$here/$job" | tail -n 1 | awk '{print $NF}')
  depth=$(grep -E "^($task: )?depth " "$here/$job" | tail -n 1 | awk '{print $NF}')
  if [[ $mode == prove ]]; then echo "full proof by induction, base depth $depth"; else echo "bounded, depth $depth"; fi
}

names=()
known=()
running=0
while read -r job task rest; do
  [[ -z "$job" || $job == \#* ]] && continue
  name=${job%.sby}_$task
  names+=("$name|$job|$task")
  if [[ $rest == known:* ]]; then known+=("$name"); fi
  echo "formal: start $job $task ($(job_kind "$job" "$task"))"
  run_job "$job" "$task" "$name" &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then
    wait -n
    running=$((running - 1))
  fi
done <"$list"
wait

passed=0
failed=0
kfail=0
for entry in "${names[@]}"; do
  IFS='|' read -r name job task <<<"$entry"
  read -r status seconds <"$build/$name.result"
  is_known=0
  for k in "${known[@]+"${known[@]}"}"; do [[ $k == "$name" ]] && is_known=1; done
  kind=$(job_kind "$job" "$task")
  if [[ $is_known -eq 1 ]]; then
    if [[ $status == PASS ]]; then
      echo "formal: KPASS $job $task, $kind, ${seconds} s (known issue no longer seen)"
    elif [[ $status == FAIL ]]; then
      echo "formal: KFAIL $job $task, $kind, ${seconds} s"
      kfail=$((kfail + 1))
    else
      echo "formal: $status $job $task (known failing, but the counterexample was not found), log $build/$name.log"
      failed=$((failed + 1))
    fi
  elif [[ $status == PASS ]]; then
    echo "formal: PASS $job $task, $kind, ${seconds} s"
    passed=$((passed + 1))
  else
    echo "formal: $status $job $task, $kind, ${seconds} s, log $build/$name.log"
    grep -E "failed assertion|Assert failed" "$build/$name.log" | head -n 3
    failed=$((failed + 1))
  fi
done

[[ $kfail -eq 0 ]] || echo "$kfail known failing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

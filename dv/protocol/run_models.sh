#!/usr/bin/env bash
# Ordering model runs
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD_DIR:-$(mktemp -d)}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}
mkdir -p "$build"

passed=0
failed=0

# Compile one model into a verifier
build_model() {
  local name=$1 src=$2
  if ! rumur --deadlock-detection stuck --pack-state off --threads "$threads" \
    --output "$build/$name.c" "$src" >"$build/$name.rumur.log" 2>&1; then
    echo "  $name: model does not compile, see $build/$name.rumur.log"
    return 1
  fi
  if ! cc -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
    >"$build/$name.cc.log" 2>&1; then
    echo "  $name: verifier does not compile, see $build/$name.cc.log"
    return 1
  fi
}

# Run a verifier under the time limit and print its size
run_verifier() {
  local name=$1 start end status
  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
  status=$?
  end=$(date +%s)
  if [ "$status" -eq 124 ]; then
    echo "  $name: no result within $limit s"
    return 2
  fi
  echo "  $name: $(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | head -n 1)," \
    "$((end - start)) s"
  return "$status"
}

# Check that a model passes every property
check_model() {
  local name=$1
  echo "model $name"
  if build_model "$name" "$here/$name.m" && run_verifier "$name"; then
    echo "  $name: pass"
    passed=$((passed + 1))
  else
    echo "  $name: FAIL, see $build/$name.log"
    failed=$((failed + 1))
  fi
}

# Check that a model without one rule fails with the expected message
check_counterexample() {
  local name=$1 rule=$2 message=$3 variant
  variant="${name}_no_$(echo "$rule" | tr 'A-Z' 'a-z')"
  echo "counterexample $variant"
  if ! grep -q "^  $rule : true;" "$here/$name.m"; then
    echo "  $variant: $rule not found in $name.m"
    failed=$((failed + 1))
    return
  fi
  sed "s/^  $rule : true;/  $rule : false;/" "$here/$name.m" >"$build/$variant.m"
  build_model "$variant" "$build/$variant.m" || { failed=$((failed + 1)); return; }
  run_verifier "$variant"
  case $? in
    1)
      if grep -qE "$message" "$build/$variant.log"; then
        echo "  $variant: fails as expected ($message), trace in $build/$variant.log"
        passed=$((passed + 1))
      else
        echo "  $variant: FAIL, wrong error, see $build/$variant.log"
        failed=$((failed + 1))
      fi
      ;;
    0)
      echo "  $variant: FAIL, no counterexample found"
      failed=$((failed + 1))
      ;;
    *)
      echo "  $variant: FAIL, see $build/$variant.log"
      failed=$((failed + 1))
      ;;
  esac
}

# Check that a copy of a model with some constants changed still passes:
# check_variant_passes MODEL VARIANT CONSTANT=VALUE...
check_variant_passes() {
  local name=$1 variant=$2 change constant value
  local edits=()
  shift 2
  echo "variant $variant"
  for change in "$@"; do
    constant=${change%%=*}
    value=${change#*=}
    if ! grep -q "^  $constant : [A-Za-z0-9_]*;" "$here/$name.m"; then
      echo "  $variant: $constant not found in $name.m"
      failed=$((failed + 1))
      return
    fi
    edits+=(-e "s/^  $constant : [A-Za-z0-9_]*;/  $constant : $value;/")
  done
  sed "${edits[@]}" "$here/$name.m" >"$build/$variant.m"
  if build_model "$variant" "$build/$variant.m" && run_verifier "$variant"; then
    echo "  $variant: passes as expected"
    passed=$((passed + 1))
  else
    echo "  $variant: FAIL, see $build/$variant.log"
    failed=$((failed + 1))
  fi
}

echo "building in $build"
check_model host_order
check_counterexample host_order FWD_COUNT_RULE "forward returned the data of another line|deadlock"
check_counterexample host_order RMW_HOLD_RULE "RMW data (for a free slot|for a slot with no RMW read|landed in a slot reused)"
check_counterexample host_order ISO_WAIT_RULE "an isolation wrote older data over a newer write"
check_counterexample host_order REFUSED_REREAD_RULE "no read waits forever for an isolation|deadlock"
check_variant_passes host_order host_order_queue ISO_QUEUE_DEPTH=1
check_variant_passes host_order host_order_queue_old_rule ISO_QUEUE_DEPTH=1 TARGETED_REREAD_RULE=false
check_model wq_pipe
check_counterexample wq_pipe BYPASS_RULE "WR data differs from the acknowledged data|forward returned (a word never written|stale data)"
check_counterexample wq_pipe FWD_COUNT_RULE "forward returned the data of another line"
check_counterexample wq_pipe RMW_HOLD_RULE "RMW data (for a free slot|for a slot with no RMW read|landed in a slot reused)"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

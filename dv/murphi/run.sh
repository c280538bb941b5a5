#!/bin/sh
# Model-check the tag lifecycle and the atl_ort/atl_rob pipeline with rumur.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-build/model}
limit=${MODEL_LIMIT:-300}
threads=${MODEL_THREADS:-0}
cc=${CC:-cc}
failures=0

mkdir -p "$build" || exit 1

# run NAME MODEL EXPECT [CONSTANT=VALUE ...] [bound=CYCLES]
# EXPECT is "pass", or the text of the check that must fail.
run() {
  name=$1
  model=$2
  expect=$3
  shift 3
  source="$build/$name.m"
  log="$build/$name.log"

  cp "$here/$model.m" "$source" || { failures=$((failures + 1)); return; }
  bound=0
  run_threads=$threads
  for setting in "$@"; do
    if [ "${setting%%=*}" = bound ]; then
      # Several threads do not search breadth first, so a bounded run would
      # skip states that they first reach on a longer path.
      bound=${setting#*=}
      run_threads=1
      continue
    fi
    constant=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $constant: " "$source"; then
      echo "FAIL $name: $model has no constant $constant"
      failures=$((failures + 1))
      return
    fi
    sed -i "s/^  $constant: .*;/  $constant: $value;/" "$source"
  done

  if ! rumur --quiet --threads "$run_threads" --deadlock-detection stuck --bound "$bound" \
         --output "$build/$name.c" "$source" ||
     ! "$cc" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "FAIL $name: could not build the verifier"
    failures=$((failures + 1))
    return
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: still running after $limit s"
    failures=$((failures + 1))
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
      echo "pass $name: $states states, $seconds s"
    else
      echo "FAIL $name: $(grep -m 1 -A 2 'error trace for' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')"
      failures=$((failures + 1))
    fi
  else
    if [ "$status" -ne 0 ] && grep -q "$expect" "$log"; then
      echo "pass $name: counterexample found ($expect)"
    else
      echo "FAIL $name: expected the check \"$expect\" to fail"
      failures=$((failures + 1))
    fi
  fi
}

# corrected protocol
run messages atl_messages pass
run messages_two_ids atl_messages pass IDS=2 REQS=3
run messages_sessions atl_messages pass REQS=3 RESETS=2 DUPS=0 DROPS=0 DRAINS=1
run pipeline atl_pipeline pass
run pipeline_dests atl_pipeline pass DESTS=2 TIMEOUTS=false
run pipeline_credits atl_pipeline pass LOCALS=2 RELEASE_DELAY=2 DESTS=2 TIMEOUTS=false DRAINS=false
run pipeline_writes atl_pipeline pass WRITES=true bound=15
run pipeline_credits_writes atl_pipeline pass LOCALS=2 RELEASE_DELAY=2 TIMEOUTS=false DRAINS=false \
  WRITES=true bound=14

# each rule as first planned must be caught
run messages_tx_discard atl_messages "an open tag token has an owner" FIX_TX_ABORT=false
run messages_alloc_health atl_messages "released from quarantine while its response" FIX_ALLOC_HEALTH=false
run messages_late_session atl_messages "late response of another request" \
  REQS=3 RESETS=2 DUPS=0 DROPS=0 DRAINS=1 FIX_LATE_SESSION=false
run messages_session_reuse atl_messages "response delivered against another request" \
  REQS=3 RESETS=2 DUPS=0 DROPS=0 DRAINS=1 FIX_SESSION_REUSE=false
run pipeline_tx_discard atl_pipeline "an open token has an owner" FIX_TX_ABORT=false
run pipeline_stale_mark atl_pipeline "abort of a request that was never due" FIX_CLEAR_MARK=false
run pipeline_next_forward atl_pipeline "next pointer read before it was written" FIX_NEXT_FORWARD=false
run pipeline_append_pop atl_pipeline "list head follows allocation order" FIX_APPEND_POP=false
run pipeline_walk_owns_head atl_pipeline "walked token already owned" FIX_WALK_OWNS_HEAD=false
run pipeline_write_forward atl_pipeline "abort of a request that was never due" FIX_WRITE_FORWARD=false
run pipeline_write_merge atl_pipeline "abort of a request that was never due" FIX_WRITE_MERGE=false
run pipeline_lookup_forward atl_pipeline "judged against a wrong destination state" \
  FIX_LOOKUP_FORWARD=false
run pipeline_fresh_select atl_pipeline "judged against a wrong destination state" \
  DESTS=2 TIMEOUTS=false FIX_FRESH_SELECT=false
run pipeline_head_fresh atl_pipeline "sent while FAILED" \
  DESTS=2 TIMEOUTS=false FIX_HEAD_FRESH=false
run pipeline_return_and_alloc atl_pipeline "ingress credits leaked" FIX_RETURN_AND_ALLOC=false

if [ "$failures" -ne 0 ]; then
  echo "$failures model run(s) failed"
  exit 1
fi
echo "all model runs passed"

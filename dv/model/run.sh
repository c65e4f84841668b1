#!/bin/sh
# Check the protocol models with rumur. Usage: run.sh [build folder]
set -e

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../../build/model}
mkdir -p "$build"

# Each of these port.m rules is turned off in a run of its own, which must fail.
port_rules="COMMIT_AT_LOOKUP RECOMPUTE_NEW_ENTRY TAG_SEES_COMMIT STAGE1_HOLDS_ENTRY
  HIT_WINS_RELEASE PARENT_UNBLOCKED XON_BEFORE_RELEASE BUSY_HOLDS_DISCARD
  REQUEST_RECHECKED EVENTS_MEET_REQUEST LOST_REFUSES_HEADERS"

status=0

# run NAME MODEL EXPECT, where EXPECT is pass or fail
run() {
  rumur --deadlock-detection off --threads 2 "$2" -o "$build/$1.c" > /dev/null
  cc -O2 -mcx16 -o "$build/$1" "$build/$1.c" -lpthread
  start=$(date +%s)
  set +e
  timeout 300 "$build/$1" > "$build/$1.log" 2>&1
  code=$?
  set -e
  seconds=$(($(date +%s) - start))
  states=$(sed -n 's/^\s*\([0-9]*\) states, .*/\1/p' "$build/$1.log" | tail -1)
  rules=$(sed -n 's/^\s*[0-9]* states, \([0-9]*\) rules.*/\1/p' "$build/$1.log" | tail -1)
  if [ $code -eq 124 ]; then
    outcome="timed out"
  elif [ $code -eq 0 ]; then
    outcome="no error"
  else
    outcome=$(grep -A 2 "error trace for the error:" "$build/$1.log" | tail -1 \
      | sed 's/^[[:space:]]*//; s/^Assertion failed: [^ ]* //')
    if [ -z "$outcome" ]; then
      outcome=$(grep -m 1 "liveness property" "$build/$1.log" | sed 's/^[[:space:]]*//; s/:$//')
    fi
  fi
  printf '%-30s %9s states %10s rules %4s s  %s\n' "$1" "${states:-?}" "${rules:-?}" "$seconds" "$outcome"
  if grep -q "out-of-range\|undefined value" "$build/$1.log"; then
    outcome="model error: $outcome"
    code=124
  fi
  if [ $code -eq 124 ] || { [ $3 = pass ] && [ $code -ne 0 ]; } || { [ $3 = fail ] && [ $code -eq 0 ]; }; then
    echo "$1: unexpected outcome (see $build/$1.log)"
    status=1
  fi
}

run link "$here/link.m" pass
run port "$here/port.m" pass
for rule in $port_rules; do
  sed "s/^\(  $rule:\) true;/\1 false;/" "$here/port.m" > "$build/port_$rule.m"
  grep -q "^  $rule: false;" "$build/port_$rule.m"
  run "port_$rule" "$build/port_$rule.m" fail
done
exit $status

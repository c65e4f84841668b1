#!/usr/bin/env bash
# A list line is: NAME STATUS TARGET COMMAND..., STATUS is "pass" (must pass) or "known" (a listed
# known issue), TARGET the make target that builds what COMMAND runs. Tests start in list order,
# JOBS at a time, and a test that runs past TEST_TIMEOUT seconds fails. A two-state simulation
# (a unit testbench or the harness) also fails unless it started from seeded random state.
set -u
list=$1
root=$(cd "$(dirname "$0")/.." && pwd)
log_dir=${BUILD:-build}/test-logs
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-1800}
rm -rf "$log_dir"
mkdir -p "$log_dir"

# The mutant runner reuses these results only for the same sources
python3 "$root/dv/mutants/run.py" --digest >"$log_dir/tree" || exit 1

run_one() {
  local name=$1 status=$2 target=$3 command=$4 start=$SECONDS result=PASS
  local log=$log_dir/$name.log
  timeout "$limit" bash -c "$command" >"$log" 2>&1
  case $? in
    0) ;;
    124) result=TIMEOUT ;;
    *) result=FAIL ;;
  esac
  if [[ $result == PASS && ($target == build/tb/* || $target == obj/pc_fabric) ]] &&
    { ! grep -q '^initial state random, seed ' "$log" || grep -q '^initial state fixed' "$log"; }; then
    echo "not started from seeded random state" >>"$log"
    result=FAIL
  fi
  printf '%s\t%s\t%s\t%d\n' "$name" "$status" "$result" $((SECONDS - start)) >"$log_dir/$name.result"
  printf '%-36s %-6s %-7s %4ds\n' "$name" "$status" "$result" $((SECONDS - start))
}

# RUNS
names=()
running=0
while read -r name status target command; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
  run_one "$name" "$status" "$target" "$command" &
  running=$((running + 1))
done <"$list"
wait

# SUMMARY
passed=0
failed=0
known=0
for name in "${names[@]}"; do
  if ! IFS=$'\t' read -r _ status result _ <"$log_dir/$name.result"; then
    status=pass
    result=FAIL
  fi
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    [[ $status == known ]] && echo "$name passes but is listed as a known issue"
  elif [[ $status == known ]]; then
    known=$((known + 1))
  else
    failed=$((failed + 1))
    tail -20 "$log_dir/$name.log" | sed "s/^/  $name: /"
  fi
done
cat "$log_dir"/*.result >"$log_dir/results.tsv"
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

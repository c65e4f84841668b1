#!/usr/bin/env bash
# Runs every test of a list and prints one summary line.
# A list line is: NAME STATUS TARGET COMMAND..., STATUS is "pass" (must pass) or "known" (a listed
# known issue), TARGET the make target that builds what COMMAND runs.
set -u
list=$1
log_dir=${BUILD:-build}/test-logs
mkdir -p "$log_dir"
passed=0
failed=0
known=0
while read -r name status target command; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  start=$SECONDS
  if timeout 900 bash -c "$command" >"$log_dir/$name.log" 2>&1; then
    result=PASS
  else
    result=FAIL
  fi
  elapsed=$((SECONDS - start))
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    [[ $status == known ]] && result="PASS (listed as a known issue)"
  elif [[ $status == known ]]; then
    known=$((known + 1))
    result="FAIL (known issue)"
  else
    failed=$((failed + 1))
    tail -20 "$log_dir/$name.log" | sed "s/^/  $name: /"
  fi
  printf '%-36s %-32s %4ds\n' "$name" "$result" "$elapsed"
done <"$list"
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

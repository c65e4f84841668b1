#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "${1:-build/formal}" && cd "${1:-build/formal}" && pwd)
passed=0
failed=0

cd "$here"
for sby_file in *.sby; do
  proof=${sby_file%.sby}
  tasks=$(sby --dumptasks "$sby_file" 2>/dev/null)
  for task in ${tasks:-""}; do
    name=$proof${task:+_$task}
    mode=$(sed -n 's/^mode //p' "$sby_file")
    depth=$(sed -n 's/^depth //p' "$sby_file")
    case $mode in
      bmc) kind="bounded, depth $depth" ;;
      *) kind="full" ;;
    esac
    start=$(date +%s)
    sby -f -d "$build/$name" "$sby_file" $task >"$build/$name.log" 2>&1
    status=$?
    seconds=$(($(date +%s) - start))
    if [ $status -eq 0 ] && grep -q 'DONE (PASS' "$build/$name.log"; then
      result=PASS
      passed=$((passed + 1))
    else
      result=FAIL
      failed=$((failed + 1))
    fi
    printf '%-14s %-18s %-5s %4d s\n' "$name" "$kind" "$result" "$seconds"
  done
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

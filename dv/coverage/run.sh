#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(mkdir -p "${1:-$root/build/coverage}" && cd "${1:-$root/build/coverage}" && pwd)
jobs=${NPROC:-2}
limit=${COVERAGE_TIMEOUT:-3600}
tree=$work/tree
data=$work/data
objects=$work/objects

# A calling make passes its command-line settings down through the environment. They are
# dropped here, because the copy names its targets with its own defaults (BUILD=build).
unset MAKEFLAGS MFLAGS MAKELEVEL BUILD VERILATOR FABRIC_CFLAGS SIM_OPT SIM_OPT_SLOW OBJCACHE MUTANT_OBJECT_CACHE

# COVERAGE BUILD OF A COPY OF THE TREE
# The copy keeps obj/pc_fabric and the testbenches of the plain build untouched. It is built by
# one make -j with the plain build's C++ options (SIM_OPT, SIM_OPT_SLOW and the cell-buffer
# testbench's own -O0), so that the testbenches and the harness share the job slots. The
# coverage counters are plain increments in the generated code, so the -O level keeps them.
rm -rf "$tree" "$data"
mkdir -p "$tree" "$data" "$objects"
for part in rtl dv include tools Makefile; do
  cp -r "$root/$part" "$tree/"
done
cd "$tree"
# The hot-spot runs are the longest and the other leaf4spine2 runs next, so they start first.
awk '!/^#/ && NF >= 4 && $3 != "obj/fabric_selftest" {
  print (/hotspot/ ? 0 : /leaf4spine2/ ? 1 : $3 == "obj/pc_fabric" ? 2 : 3), $0 }' dv/tests.list |
  sort -s -k1,1n | cut -d' ' -f2- >"$work/runs.list"
# The harness and the cell-buffer testbench take longest to build, so make starts them first.
targets=$(awk '{print $3}' "$work/runs.list" | sort -u |
  awk '{print ($1 == "obj/pc_fabric" ? 0 : $1 ~ /cbuf/ ? 1 : 2), $1}' | sort -k1,1n -k2 | cut -d' ' -f2)
coverage="verilator --coverage-line --coverage-user -f dv/coverage/cover.f"

# A cover module that names a signal the unit no longer has would get an implicit net, always
# zero, and the builds below do not warn about it.
verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Wwarn-IMPLICIT -Werror-IMPLICIT -f rtl/pc_switch.f -f rtl/pc_sva.f \
  -f dv/sim.f -f dv/coverage/cover.f --top-module pc_switch >"$work/lint.log" 2>&1 ||
  { grep -A2 IMPLICIT "$work/lint.log" | head -20; echo "a cover point names a missing signal"; exit 1; }

# The object cache lives beside the copy, so a later run compiles only the C++ that changed.
export MUTANT_OBJECT_CACHE=$objects
start=$SECONDS
make -j"$jobs" VERILATOR="$coverage" $targets >"$work/build.log" 2>&1 ||
  { tail -30 "$work/build.log"; echo "coverage build failed"; exit 1; }
echo "coverage build took $((SECONDS - start)) s"

# RUNS
# Unit testbenches name their data file on the command line, the harness takes it from the
# environment. Rows marked known may fail, and the data of every run is counted. A run is
# stopped after COVERAGE_TIMEOUT seconds, an hour by default, because the hot-spot rows with
# counters take about half an hour on a loaded machine.
run_one() {
  local name=$1 status=$2 target=$3
  shift 3
  local command="$*" begin=$SECONDS result
  if [[ $target == build/tb/* ]]; then
    command="$command +verilator+coverage+file+$data/$name.dat"
  fi
  if PC_COVERAGE_FILE="$data/$name" timeout "$limit" bash -c "$command" >"$data/$name.log" 2>&1; then
    result=PASS
  elif [[ $status == known ]]; then
    result="FAIL (known issue)"
  else
    result=FAIL
  fi
  printf '%-36s %-32s %4ds\n' "$name" "$result" $((SECONDS - begin))
}
export -f run_one
export data limit
start=$SECONDS
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$work/runs.list" | tee "$work/runs.out"
echo "runs took $((SECONDS - start)) s"
failed=$(grep -cE '^\S+ +FAIL +[0-9]+s$' "$work/runs.out" || true)

# REPORT
shopt -s nullglob
files=("$data"/*.dat)
((${#files[@]})) || { echo "no coverage data written"; exit 1; }
verdict=0
python3 "$root/dv/coverage/report.py" "${files[@]}" --root "$tree" \
  --exclusions "$root/dv/coverage/exclusions.tsv" --covers "$root/dv/coverage/cover.f" \
  --missed "$work/missed.txt" || verdict=1
if ((failed)); then
  echo "FAIL: $failed run(s) of the test list failed"
  verdict=1
fi
exit $verdict

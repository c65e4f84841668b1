#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(mkdir -p "${1:-$root/build/coverage}" && cd "${1:-$root/build/coverage}" && pwd)
jobs=${NPROC:-2}
tree=$work/tree
data=$work/data

# A calling make passes its command-line settings down through the environment. They are
# dropped here, because the copy names its targets with its own defaults (BUILD=build).
unset MAKEFLAGS MFLAGS MAKELEVEL BUILD VERILATOR FABRIC_CFLAGS SIM_OPT SIM_OPT_SLOW OBJCACHE MUTANT_OBJECT_CACHE

# COVERAGE BUILD OF A COPY OF THE TREE
# The copy keeps obj/pc_fabric and the testbenches of the plain build untouched. The -O level
# goes to the hot files and the harness's own C++ through SIM_OPT, which the Makefile passes as
# OPT_FAST and OPT_GLOBAL. The set-up files that declare the coverage points stay unoptimized
# (SIM_OPT_SLOW empty), because with it they take longer to compile than everything else together.
rm -rf "$tree" "$data"
mkdir -p "$tree" "$data"
for part in rtl dv include tools Makefile; do
  cp -r "$root/$part" "$tree/"
done
cd "$tree"
# The hot-spot runs are the longest and the other leaf4spine2 runs next, so they start first.
awk '!/^#/ && NF >= 4 && $3 != "obj/fabric_selftest" {
  print (/hotspot/ ? 0 : /leaf4spine2/ ? 1 : $3 == "obj/pc_fabric" ? 2 : 3), $0 }' dv/tests.list |
  sort -s -k1,1n | cut -d' ' -f2- >"$work/runs.list"
units=$(awk '$3 ~ /^build\/tb\// {print $3}' "$work/runs.list" | sort -u)
half=$((jobs > 3 ? jobs / 2 : 2))
coverage="verilator --coverage-line --coverage-user -f dv/coverage/cover.f"
start=$SECONDS
make -j"$half" VERILATOR="$coverage" SIM_OPT=-O1 $units >"$work/build-units.log" 2>&1 &
units_job=$!
if grep -q ' obj/pc_fabric ' "$work/runs.list"; then
  make -j"$half" VERILATOR="$coverage" SIM_OPT=-O2 SIM_OPT_SLOW= obj/pc_fabric \
    >"$work/build-fabric.log" 2>&1 || { tail -30 "$work/build-fabric.log"; echo "coverage build failed"; exit 1; }
fi
wait $units_job || { tail -30 "$work/build-units.log"; echo "coverage build failed"; exit 1; }
echo "coverage build took $((SECONDS - start)) s"

# RUNS
# Unit testbenches name their data file on the command line, the harness takes it from the
# environment. Rows marked known may fail, and the data of every run is counted.
run_one() {
  local name=$1 status=$2 target=$3
  shift 3
  local command="$*" begin=$SECONDS result
  if [[ $target == build/tb/* ]]; then
    command="$command +verilator+coverage+file+$data/$name.dat"
  fi
  if PC_COVERAGE_FILE="$data/$name" timeout 1800 bash -c "$command" >"$data/$name.log" 2>&1; then
    result=PASS
  elif [[ $status == known ]]; then
    result="FAIL (known issue)"
  else
    result=FAIL
  fi
  printf '%-36s %-32s %4ds\n' "$name" "$result" $((SECONDS - begin))
}
export -f run_one
export data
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

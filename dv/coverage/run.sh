#!/usr/bin/env bash
# Line and branch coverage of the RTL over every run of the test list.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(mkdir -p "${1:-$root/build/coverage}" && cd "${1:-$root/build/coverage}" && pwd)
jobs=${NPROC:-2}
tree=$work/tree
data=$work/data

# COVERAGE BUILD OF A COPY OF THE TREE
rm -rf "$tree" "$data"
mkdir -p "$tree" "$data"
for part in rtl dv include tools Makefile; do
  cp -r "$root/$part" "$tree/"
done
cd "$tree"
targets=$(awk '!/^#/ && NF >= 4 && $3 != "obj/fabric_selftest" {print $3}' dv/tests.list | sort -u)
make NPROC="$jobs" VERILATOR="verilator --coverage-line --coverage-user" $targets >"$work/build.log" 2>&1 \
  || { tail -30 "$work/build.log"; exit 1; }

# RUNS
# Unit testbenches name their data file on the command line, the harness takes it from the
# environment. Every run must pass, known issues included, or its data is still counted.
awk '!/^#/ && NF >= 4 && $3 != "obj/fabric_selftest"' dv/tests.list >"$work/runs.list"
run_one() {
  local name=$1 target=$2
  shift 3
  local command="$*"
  if [[ $target == build/tb/* ]]; then
    command="$command +verilator+coverage+file+$data/$name.dat"
  fi
  if PC_COVERAGE_FILE="$data/$name" timeout 1800 bash -c "$command" >"$data/$name.log" 2>&1; then
    echo "$name ran"
  else
    echo "$name FAILED (its data is still merged)"
  fi
}
export -f run_one
export data
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$work/runs.list"

# REPORT
shopt -s nullglob
files=("$data"/*.dat)
((${#files[@]})) || { echo "no coverage data written"; exit 1; }
verilator_coverage --write-info "$work/coverage.info" "${files[@]}"
python3 "$root/dv/coverage/report.py" "$work/coverage.info" "$root/dv/coverage/exclusions.tsv"

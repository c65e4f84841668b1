#!/bin/bash
# tools/layout.sh BLOCK TOP NETLIST WORK_DIR
set -euo pipefail
block=$1
top=$2
netlist=$(realpath "$3")
work=$4
root=$(pwd)
rm -rf "$work"
mkdir -p "$work"

# The flow runs as a make of its own, so the settings of the calling make must not reach it.
flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$work" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top" DESIGN_NICKNAME="$block"
  SYNTH_NETLIST_FILES="$netlist" OPENROAD_EXE="$(command -v "${LAYPNR:-laypnr}")" NUM_CORES="${PNR_CORES:-4}")

# PLACE AND ROUTE
"${flow[@]}" >"$work/flow.log" 2>&1 || { tail -30 "$work/flow.log"; exit 1; }
"${flow[@]}" run RUN_SCRIPT="$root/syn/layout_report.tcl" >"$work/report.log" 2>&1 \
  || { tail -30 "$work/report.log"; exit 1; }

# CHECKS
# Any router DRC violation, unrouted net or negative slack at either corner fails the block.
reports=$work/reports/ihp-sg13g2/$block/base
logs=$work/logs/ihp-sg13g2/$block/base
drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9]*\).*/\1/p' "$logs/5_2_route.json")
echo "router_drc_errors ${drc:-missing}" >>"$reports/layout_summary.txt"
echo "$block:"
cat "$reports/layout_summary.txt"
awk '
  $1 == "unrouted_nets" { seen_nets = 1; if ($2 != 0) bad = 1 }
  $1 == "router_drc_errors" { seen_drc = 1; if ($2 != "0") bad = 1 }
  $1 == "slow" || $1 == "fast" { corners++; if ($2 < 0 || $4 < 0) bad = 1 }
  END { exit (bad || !seen_nets || !seen_drc || corners != 2) }' "$reports/layout_summary.txt"

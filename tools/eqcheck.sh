#!/bin/bash
# tools/eqcheck.sh TOP SYNTH_NETLIST ROUTED_NETLIST STAGES WORK_DIR FILE_LIST [PARAMETER=VALUE ..]
# The synthesized netlist is proved equal to the RTL with the stages of its run as hints, then
# the routed netlist equal to the synthesized one register by register. A direct proof of a
# routed pc_cbuf against its RTL ran out of a 20-minute budget.
set -euo pipefail
top=$1
netlist=$2
routed=$3
stages=$4
work=$5
file_list=$6
shift 6
kit=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref

# eqcheck refuses inputs in its working folder, so they go one folder below it.
mkdir -p "$work/in"
rm -f "$work/equivalence.txt"
cp "$netlist" "$work/in/netlist.v"
cp "$routed" "$work/in/routed.v"
rm -rf "$work/in/stages"
cp -r "$stages" "$work/in/stages"

# REFERENCE
libs=()
for size in 256x8 256x16 256x32 512x8 512x16 512x32; do
  libs+=("$kit/sg13g2_sram/lib/RM_IHPSG13_2P_${size}_c2_bm_bist_typ_1p20V_25C.lib")
done
parameters=()
for parameter in "$@"; do parameters+=(-G "$parameter"); done
gatesyn ref --top "$top" "${parameters[@]}" --ignore-assertions $(printf -- '--lib %s ' "${libs[@]}") \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" -f "$file_list" >"$work/ref.log" 2>&1 \
  || { tail -20 "$work/ref.log"; exit 1; }

# JOB
# An x, an undriven net or a full case in the RTL leaves the value free, so the netlist may
# take any value there.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then golden_x=dont_care; fi
quoted=$(printf "'%s', " "$kit/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib" "${libs[@]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
hints: ['in/stages']
threads: ${EQCHECK_THREADS:-2}
budget_wall_s: 1200
report_json: report.json
JOB

cd "$work"
eqcheck --config job.yaml >eqcheck.log 2>&1 || { tail -20 eqcheck.log; exit 1; }
grep -h "Verdict" eqcheck.log
echo "rtl_to_synthesized equal" >>equivalence.txt

# ROUTED AGAINST SYNTHESIZED
eqcheck in/netlist.v in/routed.v --top "$top" $(printf -- '--lib %s ' "$kit/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib" "${libs[@]}") \
  --paired --clock clk --threads "${EQCHECK_THREADS:-2}" --wall 1200 --report routed.json >routed.log 2>&1 \
  || { tail -20 routed.log; exit 1; }
grep -h "^EQUIVALENT" routed.log
echo "synthesized_to_routed equal" >>equivalence.txt

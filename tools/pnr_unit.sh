#!/usr/bin/env bash
# One unit through gatesyn, laypnr under the OpenROAD flow scripts, and eqcheck
#
# tools/pnr_unit.sh UNIT OUTDIR [NAME=VALUE ...]
#
# UNIT is a folder of rtl/ whose top is tk_UNIT. The run writes
# OUTDIR/result.txt and exits 0 only when every check passed.

set -u

unit=$1
out=$(realpath -m "$2")
shift 2
top=tk_$unit
root=$(cd "$(dirname "$0")/.." && pwd)
threads=${PNR_THREADS:-3}
voted=${PNR_VOTED:-1}
kit=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell
liberty=$kit/lib/sg13g2_stdcell_slow_1p08V_125C.lib
gate_file=$root/syn/tk_clk_gate_sg13g2.sv
sdc=$root/syn/tk_unit.sdc

rm -rf "$out"
mkdir -p "$out/eq/in"
result=$out/result.txt
status=0

# File lists in the simulator's form, -F lists counting from their own folder
expand_list() {
  local dir
  dir=$(dirname "$(realpath "$1")")
  local pending=""
  local word
  for word in $(sed -e 's|//.*||' -e 's|#.*||' "$1"); do
    if [ -n "$pending" ]; then
      expand_list "$dir/$word"
      pending=""
    elif [ "$word" = "-F" ] || [ "$word" = "-f" ]; then
      pending=$word
    else
      realpath "$dir/$word"
    fi
  done
}

note() {
  echo "$*" >> "$result"
}
fail() {
  note "FAIL $*"
  status=1
}

note "unit $unit"
note "top $top"

# Synthesis at the slow corner, under the same margin as make synth
cd "$root"
if nice gatesyn tools/synth.tcl $(printf -- '-lef %s ' $kit/lef/sg13g2_tech.lef $kit/lef/sg13g2_stdcell.lef) \
    -margin syn/tk_dpc_margin.sdc -stages "$out/eq/in/stages" -voted "$voted" \
    "$top" rtl/tk_dpc.f "$sdc" "$liberty" "$out/synth" "$gate_file" "$@" \
    > "$out/synth.log" 2>&1; then
  note "synthesis passed"
else
  fail "synthesis, see $out/synth.log"
fi
summary=$out/synth/summary.txt
cells=$(awk '$1 == "cells" {print $2}' "$summary" 2>/dev/null)
area=$(awk '$NF == "cells" && NF == 3 {print $2; exit}' "$out/synth/cells.txt" 2>/dev/null)
note "synthesis cells ${cells:-none}"
note "synthesis area ${area:-none}"
if [ -z "$cells" ] || [ -z "$area" ]; then
  fail "no cell count from synthesis"
  echo "$unit: stopped after synthesis" >&2
  exit 1
fi

# Layout: the stock flow with the router as OPENROAD_EXE and the netlist above
flow=$out/flow
mkdir -p "$flow"
if (cd "$flow" && nice make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/pnr/config.mk" \
    WORK_HOME="$flow" NUM_CORES="$threads" OPENROAD_EXE="$(command -v laypnr)" \
    PNR_TOP="$top" PNR_UNIT="$unit" PNR_NETLIST="$out/synth/netlist.v" PNR_SDC="$sdc" \
    PNR_CELL_AREA="$area" finish) > "$out/flow.log" 2>&1; then
  note "layout passed"
else
  fail "layout, see $out/flow.log"
fi
reports=$flow/reports/ihp-sg13g2/$unit/base
results=$flow/results/ihp-sg13g2/$unit/base
if [ -f "$reports/unit_summary.txt" ]; then
  cat "$reports/unit_summary.txt" >> "$result"
  grep -q '^all nets routed yes$' "$reports/unit_summary.txt" || fail "unrouted nets"
  grep -q '^router drc violations 0$' "$reports/unit_summary.txt" || fail "router DRC violations"
  for corner in slow fast; do
    for check in setup hold; do
      slack=$(awk -v c=$corner -v k=$check '$1 == c && $2 == k {print $5}' "$reports/unit_summary.txt")
      if [ -z "$slack" ]; then
        fail "no $corner $check slack"
      elif awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
        fail "$corner $check slack $slack ns"
      fi
    done
  done
else
  fail "no layout summary"
fi

# Equivalence of the routed netlist with the RTL from a reset of two cycles.
# Registers are not paired one to one, because synthesis drops registers that
# nothing reads. The reference swaps the behavioural clock gate for the cell,
# as synthesis does.
eq=$out/eq
sources=$(expand_list "$root/rtl/tk_dpc.f" | sed "s|.*/tk_clk_gate\.sv$|$gate_file|")
if [ -f "$results/6_final.v" ]; then
  cp "$results/6_final.v" "$eq/in/net.v"
  params=()
  for parameter in "$@"; do
    params+=(--parameter "$parameter")
  done
  if (cd "$eq" && nice gatesyn ref --top "$top" --lib "$liberty" --findings findings.txt \
      "${params[@]}" -o in/ref.v $sources) > "$eq/ref.log" 2>&1; then
    cat > "$eq/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$liberty']
coarse_cells: true
mode: reset
reset: {rst_n: 0}
reset_cycles: 2
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: 3600
report_json: report.json
log_file: eqcheck.log
EOF
    (cd "$eq" && nice eqcheck --config job.yaml) > "$eq/run.log" 2>&1
    code=$?
    grep -h 'Verdict:' "$eq/run.log" | tail -n 1 | sed 's/^.*Verdict: /equivalence verdict /' >> "$result"
    case $code in
      0) note "equivalence proved" ;;
      1) fail "equivalence: not equivalent, see $eq/run.log" ;;
      2) fail "equivalence: no answer, see $eq/run.log" ;;
      *) fail "equivalence: exit $code, see $eq/run.log" ;;
    esac
  else
    fail "equivalence: no reference, see $eq/ref.log"
  fi
else
  fail "equivalence: no routed netlist"
fi

if [ $status -eq 0 ]; then
  note "PASS"
fi
exit $status

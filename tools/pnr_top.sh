#!/usr/bin/env bash
# One build of the whole top through gatesyn, laypnr under the OpenROAD flow
# scripts, and eqcheck of the routed netlist
#
# tools/pnr_top.sh BUILD OUTDIR [NAME=VALUE ...]
#
# BUILD names pnr/BUILD.mk. PNR_MARGIN names the synthesis margin SDC (empty
# for none), PNR_CORES the flow's cores. PNR_SYNTH names the folder of an
# earlier run of this script whose netlist and stages are taken over.
# PNR_EQ_ONLY=1 runs the equivalence check alone on the routed netlist that
# an earlier run left in OUTDIR. The run writes OUTDIR/result.txt and
# exits 0 only when every check passed.

set -u

build=$1
out=$(realpath -m "$2")
shift 2
top=tk_dpc_top
root=$(cd "$(dirname "$0")/.." && pwd)
cores=${PNR_CORES:-4}
margin=${PNR_MARGIN-syn/tk_dpc_margin.sdc}
sdc=$root/syn/tk_dpc.sdc
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
liberty=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
macro_libs=$(ls $kit/sg13g2_sram/lib/RM_IHPSG13_1P_64x64_c2_bm_bist_slow_1p08V_125C.lib)
gate_file=$root/syn/tk_clk_gate_sg13g2.sv

eq_only=${PNR_EQ_ONLY:-0}
if [ "$eq_only" != 1 ]; then
  rm -rf "$out"
fi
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
    elif [ "${word#-}" = "$word" ]; then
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

if [ "$eq_only" = 1 ]; then
  sed -i '/^equivalence\|^FAIL equivalence\|^PASS$/d' "$result"
else
note "build $build"
note "synthesis margin ${margin:-none}"

# Synthesis at the slow corner
cd "$root"
margin_option=()
if [ -n "$margin" ]; then
  margin_option=(-margin "$margin")
fi
if [ -n "${PNR_SYNTH:-}" ]; then
  cp -r "$PNR_SYNTH/synth" "$out/synth"
  cp -r "$PNR_SYNTH/eq/in/stages" "$out/eq/in/stages"
  note "synthesis taken from $PNR_SYNTH"
elif nice gatesyn tools/synth.tcl -lef $kit/sg13g2_stdcell/lef/sg13g2_tech.lef \
    -lef $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef -macro "$macro_libs" \
    "${margin_option[@]}" -stages "$out/eq/in/stages" \
    "$top" rtl/tk_dpc.f "$sdc" "$liberty" "$out/synth" "$gate_file" "$@" \
    > "$out/synth.log" 2>&1; then
  note "synthesis passed"
else
  # A netlist that misses its own estimate still goes to layout
  fail "synthesis, see $out/synth.log"
fi
if [ ! -f "$out/synth/netlist.v" ]; then
  fail "no netlist from synthesis"
  exit 1
fi
grep -E '^(cells|flops|worst setup slack) ' "$out/synth/summary.txt" | sed 's/^/synthesis /' >> "$result"

# Layout: the stock flow with laypnr as OPENROAD_EXE and the netlist above
flow=$out/flow
mkdir -p "$flow"
if (cd "$flow" && nice make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/pnr/$build.mk" \
    WORK_HOME="$flow" NUM_CORES="$cores" OPENROAD_EXE="$(command -v laypnr)" \
    PNR_NETLIST="$out/synth/netlist.v" PNR_SDC="$sdc" finish) > "$out/flow.log" 2>&1; then
  note "layout passed"
else
  fail "layout, see $out/flow.log"
fi
fi
results=$out/flow/results/ihp-sg13g2/$build/base
if [ "$eq_only" = 1 ] && grep -q '^FAIL' "$result"; then
  status=1
fi

# Equivalence of the routed netlist with the RTL from a reset of two cycles.
# The reference swaps the behavioural clock gate for the cell, as synthesis
# does, and the SRAM macros are compared at their pins.
# control_rule is off because every register's asynchronous clear comes from
# the majority voter of the reset synchronizer's three copies, and eqcheck
# takes any logic on a reset net for a possible pulse. The voter is a
# monotonic AND-OR, so neither the copies rising together at release nor one
# copy flipping can pulse it. The block has one clock and no other
# asynchronous control.
eq=$out/eq
sources=$(expand_list "$root/rtl/tk_dpc.f" | sed "s|.*/tk_clk_gate\.sv$|$gate_file|")
if [ -f "$results/6_final.v" ]; then
  cp "$results/6_final.v" "$eq/in/net.v"
  params=()
  for parameter in "$@"; do
    params+=(-G "$parameter")
  done
  if (cd "$eq" && nice gatesyn ref --top "$top" --lib "$liberty" --lib "$macro_libs" \
      --findings findings.txt "${params[@]}" -o in/ref.v $sources) > "$eq/ref.log" 2>&1; then
    cat > "$eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$liberty', '$macro_libs']
coarse_cells: true
mode: reset
reset: {rst_n: 0}
reset_cycles: 2
clock: ['clk']
hints: ['in/stages']
threads: $cores
budget_wall_s: 3600
control_rule: off
report_json: report.json
log_file: eqcheck.log
JOB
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

#!/usr/bin/env bash
# The kit's KLayout DRC and LVS on the GDS of one routed build, each under a
# wall-clock limit
#
# pnr/signoff.sh BUILD OUTDIR
#
# OUTDIR is the folder that make pnr wrote for BUILD. SIGNOFF_CORES sets the
# DRC's parts (4), DRC_LIMIT and LVS_LIMIT the limits in seconds (7200 each).
# Each check writes its verdict to OUTDIR/signoff/result.txt; a check that
# runs out of time or cannot run counts as failed.

set -u

build=$1
out=$(realpath "$2")
cores=${SIGNOFF_CORES:-4}
drc_limit=${DRC_LIMIT:-7200}
lvs_limit=${LVS_LIMIT:-7200}
checks=${SIGNOFF_CHECKS:-drc lvs}
kit=$PDK_ROOT/ihp-sg13g2
klayout_tech=$kit/libs.tech/klayout/tech
base=$out/flow/results/ihp-sg13g2/$build/base
signoff=$out/signoff
mkdir -p "$signoff"
status=0

gds=$base/6_final.gds
if [ ! -f "$gds" ]; then
  for check in $checks; do
    echo "FAIL $check: no GDS $gds" > "$signoff/$check.txt"
  done
  exit 1
fi

# DRC, the full deck
case " $checks " in *" drc "*)
result=$signoff/drc.txt
: > "$result"
start=$(date +%s)
timeout "$drc_limit" python3 "$klayout_tech/drc/run_drc.py" --path="$gds" --topcell=tk_dpc_top \
  --mp="$cores" --run_dir="$signoff/drc" > "$signoff/drc.log" 2>&1
code=$?
took=$(( $(date +%s) - start ))
if [ $code -eq 124 ]; then
  echo "FAIL drc: stopped at the limit of $drc_limit s" >> "$result"
  status=1
elif [ $code -ne 0 ]; then
  echo "FAIL drc: exit $code after $took s, see $signoff/drc.log" >> "$result"
  status=1
else
  count=$(python3 - "$signoff/drc" <<'PY'
import sys
import xml.etree.ElementTree as tree
from pathlib import Path
# The merged report holds every part's items, so it is counted alone
databases = sorted(Path(sys.argv[1]).glob("*_full.lyrdb")) or sorted(Path(sys.argv[1]).glob("*.lyrdb"))
if not databases:
    print("none")
else:
    print(sum(len(tree.parse(path).getroot().findall("./items/item")) for path in databases))
PY
)
  if [ "$count" = "none" ]; then
    echo "FAIL drc: no result database after $took s" >> "$result"
    status=1
  else
    echo "drc violations $count in $took s" >> "$result"
    [ "$count" = "0" ] || status=1
  fi
fi
;;
esac

# LVS against the routed netlist, written as CDL with the kit's cell and
# macro CDL. The flow's own LEF is read, because the DEF names its via rules.
case " $checks " in *" lvs "*)
result=$signoff/lvs.txt
: > "$result"
cdl=$signoff/tk_dpc_top.cdl
masters="$kit/libs.ref/sg13g2_stdcell/cdl/sg13g2_stdcell.cdl $(ls $kit/libs.ref/sg13g2_sram/cdl/RM_IHPSG13_1P_64x64_c2_bm_bist.cdl)"
cat > "$signoff/cdl.tcl" <<TCL
read_lef $FLOW_HOME/platforms/ihp-sg13g2/lef/sg13g2_tech.lef
read_lef $FLOW_HOME/platforms/ihp-sg13g2/lef/sg13g2_stdcell.lef
read_lef $kit/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_64x64_c2_bm_bist.lef
read_def $base/6_final.def
write_cdl -include_fillers -masters {$masters} $cdl
exit
TCL
if ! openroad -no_init -exit "$signoff/cdl.tcl" > "$signoff/cdl.log" 2>&1 || [ ! -s "$cdl" ]; then
  echo "FAIL lvs: no CDL netlist, see $signoff/cdl.log" >> "$result"
  exit 1
fi

start=$(date +%s)
timeout "$lvs_limit" python3 "$klayout_tech/lvs/run_lvs.py" --layout="$gds" --netlist="$cdl" \
  --topcell=tk_dpc_top --run_mode=deep --run_dir="$signoff/lvs" > "$signoff/lvs.log" 2>&1
code=$?
took=$(( $(date +%s) - start ))
if [ $code -eq 124 ]; then
  echo "FAIL lvs: stopped at the limit of $lvs_limit s" >> "$result"
  status=1
elif grep -rqs "Congratulations! Netlists match" "$signoff/lvs.log" "$signoff/lvs"; then
  echo "lvs match in $took s" >> "$result"
else
  echo "FAIL lvs: no match (exit $code after $took s), see $signoff/lvs.log" >> "$result"
  status=1
fi
;;
esac
exit $status

# Team tool commands, included by the Makefile

PDK_ROOT ?= /opt/pdk
SYNTH_LIBERTY ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# Simulator wrapper: SIM TOP FILELIST [ARGS...]
SIM := $(CURDIR)/tools/sim

# Elaboration check: latches, combinational loops, undriven and multiply
# driven nets are errors. The clock gate stays a black box.
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox tk_clk_gate

# Synthesis: TOP FILELIST SDC LIBERTY OUTDIR GATEFILE [NAME=VALUE ...]
SYNTH_CMD = gatesyn tools/synth.tcl

TOOL_VERSIONS = gatesyn --version; poppy --version; eqcheck --version; laypnr --version

# Team tool commands, included by the Makefile

PDK_ROOT ?= /opt/pdk
SYNTH_LIBERTY ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# Simulator wrapper: SIM TOP FILELIST [ARGS...]
SIM := $(CURDIR)/tools/sim

# Elaboration check: latches, combinational loops, undriven and multiply
# driven nets are errors. The clock gate and the SRAM macros stay black boxes,
# the macros declared by their simulation models, which are read as trusted.
# Any warning that elab_waivers.txt does not name fails the check.
ELAB_WAIVERS ?= tools/elab_waivers.txt
ELAB_CMD = python3 tools/elab_check.py --waivers $(ELAB_WAIVERS) -- \
	gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox tk_clk_gate \
	$(addprefix --blackbox ,$(SRAM_MACROS)) \
	$(addprefix --ours ,$(foreach m,$(SRAM_MACROS),dv/models/$(m).sv))

# Technology and cell LEF, so that synthesis estimates wires from the
# process rather than from the library's wire load model
SYNTH_LEF ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef/sg13g2_tech.lef \
	$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef

# Synthesis: TOP FILELIST SDC LIBERTY OUTDIR GATEFILE [NAME=VALUE ...]
SYNTH_CMD = gatesyn tools/synth.tcl $(addprefix -lef ,$(SYNTH_LEF)) \
	$(addprefix -macro ,$(SRAM_SLOW_LIBS))

TOOL_VERSIONS = gatesyn --version; poppy --version; eqcheck --version; laypnr --version

# Layout of the whole top: synthesis, the OpenROAD flow scripts with laypnr
# as OPENROAD_EXE, and eqcheck of the routed netlist: BUILD OUTDIR [NAME=VALUE ...]
PNR_CMD = PNR_CORES=4 tools/pnr_top.sh

# Gate-level simulation of a netlist with the kit's cell models, without
# timing: TOP and the files follow
GATE_MODELS ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v \
	$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v
GATE_SIM_CMD = poppy sim -nospecify --seed 1 $(addprefix -v ,$(GATE_MODELS)) --top

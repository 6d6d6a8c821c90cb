# Layout of the whole controller on IHP SG13G2, shared by both builds.
# The caller sets PNR_BUILD, PNR_NETLIST and PNR_SDC.

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = tk_dpc_top
export DESIGN_NICKNAME = $(PNR_BUILD)
export PLATFORM = ihp-sg13g2

# The netlist comes from synthesis, so the flow's own synthesis is skipped
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

export CORNERS = slow fast

export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

# Hold is repaired with 0.2 ns to spare at the fast corner
export HOLD_SLACK_MARGIN = 0.2

# Fill cells only, because the decap cells break rule M1.b of the kit's DRC
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# The reset tree is unbuffered until the resizer runs after placement, so the
# reset pins are left untimed until clock tree synthesis
export PRE_FLOORPLAN_TCL = $(PNR_DIR)reset_untimed.tcl
export PRE_CTS_TCL = $(PNR_DIR)reset_timed.tcl

export PDN_TCL = $(PNR_DIR)pdn.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)report.tcl

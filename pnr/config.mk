# Layout of one unit on IHP SG13G2, shared by every unit.
# The caller sets PNR_TOP, PNR_UNIT, PNR_NETLIST, PNR_SDC and PNR_CELL_AREA.

PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM = ihp-sg13g2

# The netlist comes from synthesis, so the flow's own synthesis is skipped
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

export CORNERS = slow fast

# Square core at 40 % utilization, never under 120 um a side, because the
# power ring needs a core of at least 100 um and sits 20 um inside the die
CORE_SIDE := $(shell awk 'BEGIN { side = sqrt($(PNR_CELL_AREA) / 0.40); if (side < 120) side = 120; printf "%d", side + 0.5 }')
DIE_SIDE := $(shell expr $(CORE_SIDE) + 40)
export DIE_AREA = 0 0 $(DIE_SIDE) $(DIE_SIDE)
export CORE_AREA = 20 20 $(shell expr $(CORE_SIDE) + 20) $(shell expr $(CORE_SIDE) + 20)

export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100

# Hold is repaired with 0.2 ns to spare at the fast corner
export HOLD_SLACK_MARGIN = 0.2

export POST_FINAL_REPORT_TCL = $(PNR_DIR)report.tcl

# Synthesis margin on top of tk_dpc.sdc
#
# Synthesis trades any slack it sees for area, so it builds the deepest paths
# to just meet its own layout estimate, and a static timing of that netlist
# with wires by fan-out then misses by about 1.5 ns. We derate late data paths
# by 20% while the netlist is built and clear the derate again before the
# timing reports, which use tk_dpc.sdc alone. The clock is never relaxed.
set_timing_derate -late 1.20

# Timing constraints of one unit laid out on its own, same clock and port rules as tk_dpc.sdc

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Every other port, the synchronized reset included, is timed against clk.
# Neighbour units launch and capture on the same edge and take a third of the
# period on their side, as the far ends of the top-level ports do.
set unit_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max 4.0 $unit_inputs
set_input_delay -clock clk -min 0.5 $unit_inputs
set_output_delay -clock clk -max 4.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

set_load 0.01 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_1 -pin X $unit_inputs

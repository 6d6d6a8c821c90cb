# Tikopia-DPC timing constraints, one 80 MHz clock

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Synchronous inputs: APB, ADC, stage samples, tracking and the strap
set sync_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot* adc_valid adc_error* stage_isense_valid* stage_isense* stage_temp_valid* stage_temp* ctrl_id trk_valid trk_code*}]

# Asynchronous inputs, each enters through a synchronizer or the reset synchronizer
set async_inputs [get_ports {rst_n stage_ready* drive_line xs_rx rail_en}]

# Input delays: the far end launches on clk and keeps a third of the period
set_input_delay -clock clk -max 4.0 $sync_inputs
set_input_delay -clock clk -min 0.5 $sync_inputs
set_input_delay -clock clk -max 4.0 $async_inputs
set_input_delay -clock clk -min 0.5 $async_inputs

# Output delays: the receiver samples on clk and needs a third of the period
set_output_delay -clock clk -max 4.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# These inputs have no timing relation to clk. Each is caught by a two-flop
# synchronizer or the reset synchronizer, so no path from them is timed.
set_false_path -from $async_inputs

set_load 0.01 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_1 -pin X $sync_inputs

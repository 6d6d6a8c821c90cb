# Asynchronous reset pins of the registers are left untimed until the reset
# tree is buffered
set reset_pins [get_pins -quiet -hierarchical */RESET_B]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}

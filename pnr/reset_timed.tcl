# Recovery and removal at the register reset pins are timed from clock tree
# synthesis on, once the resizer has buffered the reset tree
set reset_pins [get_pins -quiet -hierarchical */RESET_B]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}

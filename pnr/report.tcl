# Sign-off figures of a routed unit, run after the flow's final report with
# the extracted parasitics loaded

set summary_path $::env(REPORTS_DIR)/unit_summary.txt
set paths_path $::env(REPORTS_DIR)/unit_paths.txt
file delete -force $summary_path $paths_path

# Cells that carry logic, without fill, decap and taps
set logic_cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] ne "CORE"} {
    continue
  }
  if {[string match *decap* [$master getName]] || [string match *fill* [$master getName]]} {
    continue
  }
  incr logic_cells
}

# Router violations, one entry per violation in the router's report
set drc_path $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_path]} {
  error "report: no router DRC report $drc_path"
}
set handle [open $drc_path r]
set drc_count [regexp -all -line {^\s*violation type:} [read $handle]]
close $handle

set routed [expr {[design_is_routed] ? "yes" : "no"}]

set summary [open $summary_path w]
puts $summary "unit $::env(DESIGN_NAME)"
puts $summary "logic cells $logic_cells"
puts $summary "all nets routed $routed"
puts $summary "router drc violations $drc_count"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    puts $summary [format "%s %s worst slack %.3f ns" $corner $check $slack]
    report_checks -corner $corner -path_delay $delay -format full_clock_expanded \
      -fields {slew cap fanout} -digits 3 >> $paths_path
  }
}
close $summary

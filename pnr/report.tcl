# Sign-off figures of the routed top, run after the flow's final report with
# the extracted parasitics loaded. Timing is against the top's SDC alone.

set summary_path $::env(REPORTS_DIR)/top_summary.txt
set paths_path $::env(REPORTS_DIR)/top_paths.txt
file delete -force $summary_path $paths_path

unset_timing_derate

# Cell counts without fill and taps
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set logic_cells 0
set flops 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * double([$master getHeight]) / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set cell_area [expr {$cell_area + $area}]
    continue
  }
  if {[$master isFiller] || [$master getType] ne "CORE"} {
    continue
  }
  set name [$master getName]
  if {[string match *fill* $name] || [string match *decap* $name] || [string match *tap* $name]} {
    continue
  }
  incr logic_cells
  set cell_area [expr {$cell_area + $area}]
  # The clock gate cells hold a latch, so they are sequential but no flop
  if {[$master isSequential] && ![string match *lgcp* $name]} {
    incr flops
  }
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] * double([$core dy]) / $dbu / $dbu}]
set die [$block getDieArea]
set die_area [expr {[$die dx] * double([$die dy]) / $dbu / $dbu}]

# Router violations, one entry per violation in the router's report
set drc_path $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_path]} {
  error "report: no router DRC report $drc_path"
}
set handle [open $drc_path r]
set drc_count [regexp -all -line {^\s*violation type:} [read $handle]]
close $handle

# Antenna check of the final routing
set antenna_path $::env(REPORTS_DIR)/top_antenna.txt
set antenna_nets [check_antennas -report_file $antenna_path]

set routed [expr {[design_is_routed] ? "yes" : "no"}]

set summary [open $summary_path w]
puts $summary "design $::env(DESIGN_NAME) $::env(DESIGN_NICKNAME)"
puts $summary "all nets routed $routed"
puts $summary "router drc violations $drc_count"
puts $summary "antenna violating nets $antenna_nets"
puts $summary [format "die area %.0f um2" $die_area]
puts $summary [format "core area %.0f um2" $core_area]
puts $summary [format "cell area %.0f um2" $cell_area]
puts $summary [format "utilization %.1f %%" [expr {100.0 * $cell_area / $core_area}]]
puts $summary "logic cells $logic_cells"
puts $summary "flops $flops"
puts $summary "macros $macros"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set wns [worst_slack -$delay -corner $corner]
    set tns [total_negative_slack -$delay -corner $corner]
    puts $summary [format "%s %s wns %.3f ns tns %.3f ns" $corner $check $wns $tns]
    report_checks -corner $corner -path_delay $delay -group_path_count 5 -format full_clock_expanded \
      -fields {slew cap fanout} -digits 3 >> $paths_path
  }
}
close $summary

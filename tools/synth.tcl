# gatesyn synthesis of one top on the SG13G2 slow corner
#
# gatesyn tools/synth.tcl [-lef LEF].. [-macro LIB].. [-margin SDC] [-paths N] [-stages DIR] [-voted 0|1] TOP FILELIST SDC LIBERTY OUTDIR GATEFILE [NAME=VALUE ...]

set path_count 20
set lefs {}
set macro_libs {}
set margin ""
set stages ""
set need_voted 1
while {[llength $argv] > 0 && [string index [lindex $argv 0] 0] eq "-"} {
  set argv [lassign $argv option value]
  switch -- $option {
    -lef {lappend lefs $value}
    -macro {lappend macro_libs $value}
    -paths {set path_count $value}
    -margin {set margin $value}
    -stages {set stages $value}
    -voted {set need_voted $value}
    default {
      puts stderr "synth: unknown option $option"
      exit 2
    }
  }
}
if {[llength $argv] < 6} {
  puts stderr "usage: gatesyn tools/synth.tcl \[-lef LEF\].. \[-macro LIB\].. \[-margin SDC\] \[-paths N\] \[-stages DIR\] \[-voted 0|1\] TOP FILELIST SDC LIBERTY OUTDIR GATEFILE \[NAME=VALUE ...\]"
  exit 2
}
lassign $argv top filelist sdc liberty outdir gatefile
set parameters [lrange $argv 6 end]
file mkdir $outdir

# Results of an earlier run must not pass for this one's
foreach name {netlist.v cells.txt registers.txt timing.txt endpoints.txt estimate.txt summary.txt} {
  file delete -force [file join $outdir $name]
}

# File lists in the simulator's form: -F lists count from their own folder
proc expand_list {path} {
  set dir [file dirname [file normalize $path]]
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set files {}
  set pending ""
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line "" line
    foreach word $line {
      if {$pending ne ""} {
        lappend files {*}[expand_list [file join $dir $word]]
        set pending ""
      } elseif {$word eq "-F" || $word eq "-f"} {
        set pending $word
      } else {
        lappend files [file normalize [file join $dir $word]]
      }
    }
  }
  return $files
}

set sources {}
foreach path [expand_list $filelist] {
  if {![file exists $path]} {
    puts stderr "synth: missing source $path"
    exit 1
  }
  if {[file tail $path] eq "tk_clk_gate.sv"} {
    lappend sources [file normalize $gatefile]
  } else {
    lappend sources $path
  }
}

# Without the technology LEF the wires come from the library's wire load
# model, which more than doubles the netlist and hides the real late paths.
if {[llength $lefs] == 0} {
  puts stderr "synth: no LEF given, so the wires would come from the wire load model"
  exit 1
}
# Macro libraries come after the cells, because the first sets the time unit
read_liberty $liberty
foreach macro_lib $macro_libs {
  if {![file exists $macro_lib]} {
    puts stderr "synth: missing macro library $macro_lib"
    exit 1
  }
  read_liberty $macro_lib
}
foreach lef $lefs {
  if {![file exists $lef]} {
    puts stderr "synth: missing LEF $lef"
    exit 1
  }
  read_lef $lef
}

# Registers store the value of the source, so that an equivalence check
# can pair them by name
set_design_rules -same_polarity

set options [list -top $top]
foreach parameter $parameters {
  lappend options -parameter $parameter
}
# The margin may hold derates alone, and the SDC none, because the derates
# are cleared again after synthesis
proc sdc_commands {path} {
  set handle [open $path r]
  set commands {}
  foreach line [split [read $handle] "\n"] {
    regsub {#.*$} $line "" line
    if {[regexp {^\s*(\S+)} $line -> command]} {
      lappend commands $command
    }
  }
  close $handle
  return $commands
}
if {$margin ne ""} {
  if {[lsort -unique [sdc_commands $margin]] ne "set_timing_derate"} {
    puts stderr "synth: $margin may hold set_timing_derate lines only"
    exit 1
  }
  if {[lsearch -exact [sdc_commands $sdc] set_timing_derate] >= 0} {
    puts stderr "synth: $sdc sets derates, which the margin would clear"
    exit 1
  }
}

read_rtl {*}$options {*}$sources
read_sdc $sdc
if {$margin ne ""} {
  read_sdc $margin
}
# The stages guide the equivalence check of the routed netlist
if {$stages ne ""} {
  file delete -force $stages
  synthesize -stages $stages
} else {
  synthesize
}

# The margin file holds derates only. They shape the netlist, and clearing
# them here leaves every report timed against the SDC alone.
if {$margin ne ""} {
  unset_timing_derate
}

write_netlist $outdir/netlist.v
write_register_record $outdir/registers.txt

# Worst paths at the constrained period, every endpoint on a line, and the
# layout estimate
report_checks -path_count $path_count -digits 3 -as_given > $outdir/timing.txt
report_checks -path_count 1000000 -format end -digits 3 -as_given > $outdir/endpoints.txt
report_estimate -path_count 4 > $outdir/estimate.txt

write_cell_counts -netlist $outdir/netlist.v -top $top $outdir/cells.txt
set cell_count ""
set handle [open $outdir/cells.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^\s*([0-9]+)\s+[0-9.]+\s+cells\s*$} $line -> count]} {
    set cell_count $count
    break
  }
}
close $handle
if {$cell_count eq ""} {
  puts stderr "synth: no cell count in $outdir/cells.txt"
  exit 1
}

# Voted registers: every copy bit must be its own flop
set handle [open $outdir/registers.txt r]
set lines [split [read $handle] "\n"]
close $handle
array set kept {}
array set lost {}
set instances {}
foreach line $lines {
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  set fields [split $line "\t"]
  set source [lindex $fields 0]
  set fate [lindex $fields 1]
  if {![regexp {^(.*)\.copy([012])_q(\[[0-9]+\])?$} $source -> instance copy index]} {
    continue
  }
  if {[lsearch -exact $instances $instance] < 0} {
    lappend instances $instance
    foreach number {0 1 2} {
      set kept($instance,$number) 0
    }
    set lost($instance) {}
  }
  if {$fate eq "kept"} {
    incr kept($instance,$copy)
  } else {
    lappend lost($instance) "$source $fate [lrange $fields 5 end]"
  }
}

set tmr_bad 0
set tmr_bits 0
foreach instance $instances {
  set counts [list $kept($instance,0) $kept($instance,1) $kept($instance,2)]
  incr tmr_bits [expr {[lindex $counts 0] + [lindex $counts 1] + [lindex $counts 2]}]
  if {[llength [lsort -unique $counts]] != 1 || [llength $lost($instance)] > 0} {
    set tmr_bad 1
    puts "voted register $instance: kept copy bits $counts"
    foreach entry $lost($instance) {
      puts "  not kept: $entry"
    }
  }
}

set slack [worst_slack -max -as_given]

# Endpoints, grouped by the instance under the top
set handle [open $outdir/endpoints.txt r]
set lines [split [read $handle] "\n"]
close $handle
set endpoint_count 0
set failing 0
set worst_start ""
set worst_end ""
set groups {}
foreach line $lines {
  if {$line eq ""} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> end_point end_slack start_point]} {
    puts stderr "synth: unparsed endpoint line: $line"
    exit 1
  }
  incr endpoint_count
  if {$end_slack < 0} {
    incr failing
  }
  if {$worst_end eq ""} {
    set worst_start $start_point
    set worst_end $end_point
    set worst_listed $end_slack
  }
  set group "(top)"
  if {[string first . $end_point] < 0 && [string first / $end_point] < 0} {
    set group "(outputs)"
  } elseif {[regexp {^(u_[^./\[]+)\.} $end_point -> instance]} {
    set group $instance
  }
  if {![dict exists $groups $group]} {
    dict set groups $group [list $end_slack $start_point $end_point 0]
  }
  if {$end_slack < 0} {
    dict set groups $group [lreplace [dict get $groups $group] 3 3 \
      [expr {[lindex [dict get $groups $group] 3] + 1}]]
  }
}
if {$endpoint_count == 0} {
  puts stderr "synth: no timed endpoint in $outdir/endpoints.txt"
  exit 1
}
if {abs($worst_listed - $slack) > 0.001} {
  puts stderr "synth: the endpoint list starts at slack $worst_listed, not at the worst slack $slack"
  exit 1
}

# Slack of the layout estimate, the least over its paths
set estimate_slack ""
set handle [open $outdir/estimate.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> path_slack]} {
    if {$estimate_slack eq "" || $path_slack < $estimate_slack} {
      set estimate_slack $path_slack
    }
  }
}
close $handle
if {$estimate_slack eq ""} {
  puts stderr "synth: no path slack in $outdir/estimate.txt"
  exit 1
}

# Polarity: only registers that reset to one may store the complement,
# because the library has no flip-flop with a set pin
set handle [open $outdir/registers.txt r]
set flop_count 0
set inverted 0
set inverted_bad {}
foreach line [split [read $handle] "\n"] {
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  set fields [split $line "\t"]
  if {[lindex $fields 1] ne "kept"} {
    continue
  }
  incr flop_count
  if {[lindex $fields 4] eq "inverted"} {
    incr inverted
    if {![regexp {\$_[A-Z]+_[PN][PN]1[PN]?_$} [lindex $fields 2]]} {
      lappend inverted_bad [lindex $fields 0]
    }
  }
}
close $handle

set handle [open $outdir/summary.txt w]
puts $handle "top $top"
puts $handle "parameters [expr {[llength $parameters] ? [join $parameters { }] : {defaults}}]"
puts $handle "liberty [file tail $liberty]"
puts $handle "lef [join [lmap lef $lefs {file tail $lef}] { }]"
puts $handle "synthesis margin [expr {$margin eq {} ? {none} : "[file tail $margin], cleared before timing"}]"
puts $handle "cells $cell_count"
puts $handle "flops $flop_count"
puts $handle "worst setup slack [format %.3f $slack] ns"
puts $handle "worst path from $worst_start to $worst_end"
puts $handle "failing endpoints $failing of $endpoint_count"
puts $handle "layout estimate slack [format %.3f $estimate_slack] ns"
puts $handle "voted registers [llength $instances], flops in their copies $tmr_bits"
puts $handle "registers stored inverted $inverted, [llength $inverted_bad] of them without a reset value of one"
puts $handle "worst slack by unit"
foreach group [lsort [dict keys $groups]] {
  lassign [dict get $groups $group] group_slack group_start group_end group_failing
  puts $handle [format "  %-16s %9.3f ns  %5d failing  from %s to %s" \
    $group $group_slack $group_failing $group_start $group_end]
}
close $handle
report_worst_slack -max -as_given
puts "cells: $cell_count, flops: $flop_count"
puts "voted registers: [llength $instances] instances, $tmr_bits copy flops"
puts "summary: $outdir/summary.txt, paths: $outdir/timing.txt"

if {$need_voted && [llength $instances] == 0} {
  puts stderr "synth: no voted register found in the register record"
  exit 1
}
if {$tmr_bad} {
  puts stderr "synth: voted register copies were merged or removed"
  exit 1
}
if {[llength $inverted_bad] > 0} {
  puts stderr "synth: registers store the complement: [lrange $inverted_bad 0 9]"
  exit 1
}
# Without a margin the static slack, with wires by fan-out, is only
# reported, because the routed netlist has shown it to be far too pessimistic.
# The layout estimate decides.
if {$estimate_slack < 0 || ($margin ne "" && $slack < 0)} {
  puts stderr "synth: negative setup slack"
  exit 1
}

# gatesyn synthesis of one top on the SG13G2 slow corner
#
# gatesyn tools/synth.tcl TOP FILELIST SDC LIBERTY OUTDIR GATEFILE [NAME=VALUE ...]
# GATEFILE replaces the behavioural tk_clk_gate of the file list. Writes
# OUTDIR/netlist.v, cells.txt, registers.txt and summary.txt, and exits 1 on
# negative setup slack or on a voted register whose copies did not all survive.

if {[llength $argv] < 6} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILELIST SDC LIBERTY OUTDIR GATEFILE \[NAME=VALUE ...\]"
  exit 2
}
lassign $argv top filelist sdc liberty outdir gatefile
set parameters [lrange $argv 6 end]
file mkdir $outdir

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

read_liberty $liberty
set options [list -top $top]
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$sources
read_sdc $sdc
synthesize

write_netlist $outdir/netlist.v
write_register_record $outdir/registers.txt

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

set slack [worst_slack -max]
set handle [open $outdir/summary.txt w]
puts $handle "top $top"
puts $handle "worst setup slack [format %.3f $slack] ns"
puts $handle "cells $cell_count"
puts $handle "voted registers [llength $instances], flops in their copies $tmr_bits"
close $handle
report_worst_slack -max
puts "cells: $cell_count"
puts "voted registers: [llength $instances] instances, $tmr_bits copy flops"
puts "summary: $outdir/summary.txt, cells: $outdir/cells.txt"

if {[llength $instances] == 0} {
  puts stderr "synth: no voted register found in the register record"
  exit 1
}
if {$tmr_bad} {
  puts stderr "synth: voted register copies were merged or removed"
  exit 1
}
if {$slack < 0} {
  puts stderr "synth: negative setup slack"
  exit 1
}

# OpenSTA setup timing of the synthesized netlist at the ASAP7 slow corner: ideal clocks,
# no wire load, before placement. Writes $REPORT and one SYNTH line per path group.
set report $::env(REPORT)
set cfg    $::env(FDM_CFG)
set top    $::env(FDM_TOP)
set top_n  10

sta::suppress_msg 1212 ;# ASAP7 Liberty: timing group on an output port, harmless
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $top
read_sdc $::env(SDC)

# Reset nets are unbuffered until placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

proc ns {time} {
  return [format %.3f [expr {[sta::time_sta_ui $time] / 1000.0}]]
}

# Combinational cells between the startpoint and the endpoint. Path pins run from the
# endpoint back to the clock source; a register startpoint's own output is not a level.
proc logic_levels {path_end} {
  set levels 0
  foreach pin [[$path_end path] pins] {
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  if {![[get_property $path_end startpoint] is_top_level_port]} {
    incr levels -1
  }
  return $levels
}

# A register bus as one name: bit and channel indices and cell suffixes dropped.
proc family {pin} {
  set name [get_full_name $pin]
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {\$_[A-Z0-9_]+_/[A-Z]+$} $name {} name
  return $name
}

proc path_row {path_end} {
  return [format "%9s %6s  %s -> %s" [ns [$path_end slack]] [logic_levels $path_end] \
            [get_full_name [get_property $path_end startpoint]] \
            [get_full_name [get_property $path_end endpoint]]]
}

# Synthesis figures: area from the Yosys statistics, cells and macros from the netlist.
set stat_file [open $::env(STAT)]
set stat [read $stat_file]
close $stat_file
if {![regexp "Chip area for module '\\\\?$top':\\s*(\[0-9.\]+)" $stat -> area]} {
  error "synth_stat: chip area of $top missing"
}
set cells  [llength [get_cells *]]
set macros [llength [get_cells -filter "ref_name == fakeregfile_128x64" *]]
if {$cells == 0 || $macros == 0} {
  error "netlist: $cells cells, $macros macros"
}

set out [open $report w]
puts $out "Fafnir-DMA robot-$cfg, ASAP7 RVT slow corner (SS 0.63 V 100 C), OpenSTA setup"
puts $out "Synthesized netlist, ideal clocks, no wire load, before placement; data pins only."
puts $out "Macros: fakeregfile_128x64 Liberty (its only corner)."
puts $out "cells $cells  area $area um2  macros $macros"
puts $out ""

# Every port has its delay, every register its clock, and there is no loop. Unconstrained
# endpoints also catch an output whose delay names no clock, which -no_output_delay passes.
set check_file [file rootname $report]_check_setup.txt
check_setup -verbose -no_input_delay -no_output_delay -no_clock -multiple_clock -loops \
  -generated_clocks -unconstrained_endpoints > $check_file
set check [open $check_file]
set findings [string trim [read $check]]
close $check
if {$findings ne ""} {
  close $out
  error "check_setup: $findings"
}
puts $out "check_setup: no port without a delay, unconstrained endpoint, register without one clock, or loop"
puts $out ""

# One group per clock for paths inside its domain; max-delay crossings form "path delay".
set groups {}
foreach clk [all_clocks] {
  lappend groups [get_name $clk] [get_name $clk]
}
lappend groups cdc "path delay"

set summary {}
foreach {name group} $groups {
  set worst [find_timing_paths -path_group [list $group] -group_path_count 1 -sort_by_slack]
  if {[llength $worst] == 0} {
    close $out
    error "no timed paths in group '$group'"
  }
  # A path end lives only until the next search: read it out first.
  set wns    [[lindex $worst 0] slack]
  set levels [logic_levels [lindex $worst 0]]
  set failing [find_timing_paths -path_group [list $group] -slack_max 0 \
                 -group_path_count 1000000 -endpoint_path_count 1]
  set tns 0.0
  foreach path_end $failing {
    set tns [expr {$tns + [$path_end slack]}]
  }
  lappend summary [format \
    "SYNTH cfg=%s clock=%s wns=%s tns=%s failing=%d levels=%d cells=%d area=%s macros=%d" \
    $cfg $name [ns $wns] [ns $tns] [llength $failing] $levels $cells $area $macros]

  # Distinct register-to-register paths, worst first: the ones to pipeline.
  set families [dict create]
  foreach path_end [find_timing_paths -path_group [list $group] -group_path_count 20000 \
                      -endpoint_path_count 1 -sort_by_slack] {
    set key "[family [get_property $path_end startpoint]] -> [family [get_property $path_end endpoint]]"
    if {![dict exists $families $key]} {
      dict set families $key [list [ns [$path_end slack]] [logic_levels $path_end] 0]
    }
    dict set families $key [lreplace [dict get $families $key] 2 2 \
      [expr {[lindex [dict get $families $key] 2] + 1}]]
  }
  puts $out "== $name: worst $top_n register families (slack ns, logic levels, endpoints, start -> end)"
  foreach key [lrange [dict keys $families] 0 [expr {$top_n - 1}]] {
    lassign [dict get $families $key] slack levels count
    puts $out [format "%9s %6s %6s  %s" $slack $levels $count $key]
  }
  puts $out ""

  puts $out "== $name: worst $top_n endpoints (slack ns, logic levels, start -> end)"
  foreach path_end [find_timing_paths -path_group [list $group] -group_path_count $top_n \
                      -endpoint_path_count 1 -sort_by_slack] {
    puts $out [path_row $path_end]
  }
  puts $out ""
}
puts $out "== summary"
foreach line $summary {
  puts $out $line
}
puts $out ""
close $out

# Full worst paths per group, with each cell's RTL source where synthesis kept it.
foreach {name group} $groups {
  report_checks -path_group [list $group] -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout capacitance slew src_attr} -digits 1 >> $report
}

puts "report: $report"
foreach line $summary {
  puts $line
}

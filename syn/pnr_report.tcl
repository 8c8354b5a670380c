# Sign-off figures of a layout: setup, hold, crossings and recovery/removal at the slow
# and the fast corner, area and typical power, and for the routed design DRC,
# antennas and routing. Runs in openroad under the flow's environment; one PNR line each.
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set report  $::env(REPORT)
set stage   [expr {[info exists ::env(PNR_STAGE)] ? $::env(PNR_STAGE) : "6_final"}]
set misses  {}

sta::suppress_msg 1212 ;# ASAP7 Liberty: timing group on an output port, harmless

# Slow (SS 0.63 V 100 C), fast (FF 0.77 V 0 C) and typical (TT 0.7 V 25 C) cell corners.
# The fakeregfile macro has one Liberty view, read into every corner.
define_corners WC BC TC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
foreach lib [concat $::env(TC_NLDM_LIB_FILES) $::env(ADDITIONAL_LIBS)] {
  read_liberty -corner TC $lib
}

read_db $results/$stage.odb
# The flow writes no SDC after the fill step; the final database keeps 6_1_fill's.
set sdc [expr {$stage eq "6_final" ? "6_1_fill" : $stage}]
read_sdc $results/$sdc.sdc
if {$stage eq "6_final"} {
  if {![file exists $results/6_final.spef]} {
    error "6_final.spef missing: no routed parasitics"
  }
  read_spef $results/6_final.spef
  set parasitics "extracted from the routed design (OpenRCX)"
} else {
  estimate_parasitics -placement
  set parasitics "estimated from placement (trial run, not sign-off)"
}
set_propagated_clock [all_clocks]
# The reset trees are buffered by now: time recovery and removal too.
set sta_recovery_removal_checks_enabled 1

set out [open $report w]
proc line {text} {
  puts $::out $text
  puts $text
}
proc ns {time} {
  return [format %.3f [expr {[sta::time_sta_ui $time] / 1000.0}]]
}

# Worst slack and total negative slack of one path group at one corner.
proc group_figures {group corner delay} {
  set worst [find_timing_paths -path_group [list $group] -corner $corner \
               -path_delay $delay -group_path_count 1 -sort_by_slack]
  if {[llength $worst] == 0} {
    return {}
  }
  set wns [[lindex $worst 0] slack]
  set start [get_full_name [get_property [lindex $worst 0] startpoint]]
  set end [get_full_name [get_property [lindex $worst 0] endpoint]]
  set failing [find_timing_paths -path_group [list $group] -corner $corner \
                 -path_delay $delay -slack_max 0 -group_path_count 100000 \
                 -endpoint_path_count 1]
  set tns 0.0
  foreach path_end $failing {
    set tns [expr {$tns + [$path_end slack]}]
  }
  return [list [ns $wns] [ns $tns] [llength $failing] $start $end]
}

line "Fafnir-DMA $::env(DESIGN_NICKNAME) layout ($stage), ASAP7; parasitics $parasitics"
line "fakeregfile_128x64: one Liberty corner, used at every corner below"
if {$stage eq "6_final"} {
  # Nets the SPEF names but the database lacks keep no wire RC: report how many.
  set annot_file [file rootname $report]_annotation.txt
  report_parasitic_annotation -report_unannotated > $annot_file
  set annot_text [read [open $annot_file]]
  if {![regexp {Found (\d+) unannotated drivers} $annot_text -> unannotated]} {
    error "report_parasitic_annotation: no unannotated count in $annot_file"
  }
  set clk_unannotated [regexp -all -line {clkbuf\S*s_clk} $annot_text]
  line "PNR parasitics unannotated_drivers=$unannotated of_them_s_clk_tree=$clk_unannotated"
}

# Every check at both corners; a group a check expects and finds empty is an error.
set clk_groups {}
foreach clk [all_clocks] {
  lappend clk_groups [get_name $clk]
}
# Hold has no "path delay" group: the crossing bounds are max delays only, so a
# crossing's hold is timed in its capture clock's group.
set expected [dict create setup [concat $clk_groups [list "path delay"]] hold $clk_groups]
set checks [list setup WC max setup BC max hold WC min hold BC min]
foreach {check corner delay} $checks {
  foreach group [dict get $expected $check] {
    set figures [group_figures $group $corner $delay]
    if {$figures eq {}} {
      error "no $check paths in group '$group' at corner $corner"
    }
    lassign $figures wns tns failing start end
    set name [expr {$group eq "path delay" ? "crossings" : $group}]
    line [format "PNR %s corner=%s group=%s wns=%s tns=%s failing=%d worst=%s->%s" \
            $check $corner $name $wns $tns $failing $start $end]
    if {$failing > 0} {
      lappend misses "$check $name $corner wns $wns"
    }
  }
}

# Recovery and removal on the asynchronous resets.
foreach {check corner delay} {recovery WC max recovery BC max removal WC min removal BC min} {
  set figures [group_figures "asynchronous" $corner $delay]
  if {$figures eq {}} {
    error "no $check checks at corner $corner: the asynchronous group is empty"
  }
  lassign $figures wns tns failing start end
  line [format "PNR %s corner=%s wns=%s tns=%s failing=%d worst=%s->%s" \
          $check $corner $wns $tns $failing $start $end]
  if {$failing > 0} {
    lappend misses "$check $corner wns $wns"
  }
}

# Instances, macros, area and utilisation from the database.
set block [ord::get_db_block]
set cells 0
set physical 0
set macros 0
set std_area 0.0
set macro_area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[string match "FILLER*" [$master getName]] || [string match "TAPCELL*" [$master getName]]
            || [string match "DECAP*" [$master getName]]} {
    incr physical
  } else {
    incr cells
    set std_area [expr {$std_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
if {$cells == 0 || $macros == 0 || $core_area == 0} {
  error "database: $cells cells, $macros macros, core $core_area um2"
}
line [format "PNR area cells=%d macros=%d physical_only=%d std_area=%.1f macro_area=%.1f core=%.1f die=%.1f utilisation=%.3f" \
        $cells $macros $physical $std_area $macro_area $core_area $die_area \
        [expr {($std_area + $macro_area) / $core_area}]]

# Routing, DRC and antennas exist only for the routed design.
if {$stage eq "6_final"} {
  # Routing: signal nets with more than one pin and no wire are unrouted.
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL"} continue
    if {[expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}] < 2} continue
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  line "PNR routing unrouted_nets=$unrouted"
  if {$unrouted > 0} {
    lappend misses "$unrouted unrouted nets"
  }

  # Router DRC: the detailed router's final violation report.
  set drc_file $reports/5_route_drc.rpt
  if {![file exists $drc_file]} {
    error "router DRC report missing: $drc_file"
  }
  set drc_text [read [open $drc_file]]
  set drc [regexp -all -line {^\s*violation type:} $drc_text]
  line "PNR drc violations=$drc source=5_route_drc.rpt"
  if {$drc > 0} {
    lappend misses "$drc DRC violations"
  }

  # Antennas on the routed nets.
  set antenna_file [file rootname $report]_antenna.txt
  set antenna_nets [check_antennas -report_file $antenna_file]
  if {![string is integer -strict $antenna_nets]} {
    error "check_antennas returned '$antenna_nets'"
  }
  line "PNR antenna violating_nets=$antenna_nets"
  if {$antenna_nets > 0} {
    lappend misses "$antenna_nets antenna nets"
  }

} else {
  line "PNR routing, drc, antenna: not run at $stage"
}

# Power at the typical corner, default switching activity.
set power_file [file rootname $report]_power.txt
report_power -corner TC > $power_file
set power_text [read [open $power_file]]
if {![regexp -line {^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)} $power_text -> internal switching leakage total]} {
  error "report_power: no Total line in $power_file"
}
line [format "PNR power corner=TC total_mw=%.3f internal_mw=%.3f switching_mw=%.3f leakage_mw=%.3f activity=default" \
        [expr {$total * 1e3}] [expr {$internal * 1e3}] [expr {$switching * 1e3}] [expr {$leakage * 1e3}]]
close $out

# Worst paths of each check, appended after the summary.
foreach {check corner delay} $checks {
  report_checks -corner $corner -path_delay $delay -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout capacitance slew} -digits 1 >> $report
}

if {[llength $misses] > 0} {
  puts "PNR missed: [join $misses {; }]"
  exit 1
}
puts "PNR all sign-off checks met"

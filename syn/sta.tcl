# run through the flow's run target, which sets up the corners and library lists
source $::env(SCRIPTS_DIR)/util.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
set stage [expr {[info exists ::env(CPD_STAGE)] ? $::env(CPD_STAGE) : "synth"}]
if {$stage eq "final"} {
  read_db $::env(RESULTS_DIR)/6_final.odb
  read_sdc $::env(RESULTS_DIR)/6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set sta_recovery_removal_checks_enabled 1
} else {
  read_db $::env(RESULTS_DIR)/1_synth.odb
  read_sdc $::env(SDC_FILE)

  # Leave recovery and removal out before placement, because each synchronized reset is still one
  # unbuffered net with thousands of loads and its slack would mean nothing.
  set sta_recovery_removal_checks_enabled 0
}

set report [open $::env(REPORTS_DIR)/cpd_sta_$stage.rpt w]

# worst slack, total negative slack and failing endpoints of one path group
proc group_slack {group kind corner} {
  # an unknown group name is dropped with a warning and the query then returns every group
  if {![sta::is_path_group_name $group]} {
    error "no path group $group"
  }
  set failing [find_timing_paths -path_delay $kind -path_group [list $group] -corner $corner \
    -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0]
  set tns 0.0
  foreach path $failing {
    set tns [expr {$tns + [get_property $path slack]}]
  }
  set worst [find_timing_paths -path_delay $kind -path_group [list $group] -corner $corner]
  set wns none
  if {[llength $worst] > 0} {
    set wns [format %.1f [get_property [lindex $worst 0] slack]]
  }
  return "wns $wns tns [format %.1f $tns] failing [llength $failing]"
}

# size
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
puts $report "clocks $clocks"
puts $report "size cells $cells macros $macros area_um2 [format %.1f $area]"

# a signal net with two or more pins and no wire is unrouted
if {$stage eq "final"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] eq "SIGNAL" && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1
        && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $report "route nets [llength [$block getNets]] unrouted $unrouted"
}

# slack per clock and corner
foreach corner {WC BC} {
  foreach clock $clocks {
    foreach {check kind} {setup max hold min} {
      puts $report "slack $corner $clock $check [group_slack $clock $kind $corner]"
    }
  }
}

# the clock crossings bounded by set_max_delay form a path group of their own
if {[llength $clocks] > 1} {
  foreach corner {WC BC} {
    puts $report "crossing $corner [group_slack {path delay} max $corner]"
  }
}

# OpenSTA puts every recovery and removal check in this group, whatever the clock
if {$stage eq "final"} {
  foreach corner {WC BC} {
    foreach {check kind} {recovery max removal min} {
      puts $report "async $corner $check [group_slack asynchronous $kind $corner]"
    }
  }
}
close $report

# worst paths for the designers
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 200 -endpoint_path_count 1 \
    -fields {fanout} -digits 1 > $::env(REPORTS_DIR)/cpd_paths_${stage}_$corner.rpt
}
report_checks -path_delay min -corner BC -group_path_count 50 -digits 1 \
  > $::env(REPORTS_DIR)/cpd_hold_${stage}_BC.rpt
if {$stage eq "final"} {
  foreach corner {WC BC} {
    report_checks -path_delay min_max -path_group asynchronous -corner $corner -group_path_count 20 \
      -fields {fanout} -digits 1 > $::env(REPORTS_DIR)/cpd_async_${stage}_$corner.rpt
  }
}

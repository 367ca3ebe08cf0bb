# setup and hold by corner, run through the flow's run target with
# TIMING_STAGE set to synth or final

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(TIMING_STAGE)
set results $::env(RESULTS_DIR)
set report $::env(REPORTS_DIR)/timing_$stage.rpt

if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # before placement the reset is one unbuffered net to every flop, so only
  # data pins are timed and no path starts on the reset port or on the
  # synchronizer that drives the net. The layout times all of them.
  set ::sta_recovery_removal_checks_enabled 0
  set reset_sources [get_ports rst_ni]
  foreach flop [get_cells -quiet -hierarchical *u_rst_sync.sync_q*] {
    lappend reset_sources $flop
  }
  set_false_path -from $reset_sources
} elseif {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $results/6_final.spef
} else {
  error "TIMING_STAGE must be synth or final"
}

set slack [dict create]
foreach corner {WC BC} {
  foreach check {max min} {
    dict set slack $corner $check [sta::worst_slack -$check -corner $corner]
  }
}

set channel [open $report w]
puts $channel "design $::env(DESIGN_NAME) $::env(DESIGN_NICKNAME) stage $stage"
puts $channel "instances [llength [get_cells *]]"
set worst [lindex [find_timing_paths -path_delay max -corner WC -sort_by_slack] 0]
if {$worst ne ""} {
  set path [$worst path]
  puts $channel [format "WC worst path %s to %s, arrival %.1f ps" \
    [get_full_name [[$path start_path] pin]] [get_full_name [$path pin]] \
    [sta::time_sta_ui [$path arrival]]]
}
foreach corner {WC BC} {
  puts $channel [format "%s setup %.1f ps hold %.1f ps" $corner \
    [dict get $slack $corner max] [dict get $slack $corner min]]
}
close $channel

report_checks -path_delay max -corner WC -group_path_count 3 -fields {fanout} \
  -digits 1 >> $report
report_checks -path_delay min -corner BC -fields {fanout} -digits 1 >> $report

# worst path inside the unit, away from the port budgets
report_checks -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -fields {fanout} -digits 1 >> $report

# routed layout: every net routed and no router violation left
set failures {}
if {$stage eq "final"} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  set violations 0
  set drc $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $drc]} {
    lappend failures "no router drc report"
  } else {
    set drc_channel [open $drc r]
    set violations [regexp -all -line {^\s*violation type:} [read $drc_channel]]
    close $drc_channel
  }
  # the router log gives the count left after its last iteration
  set route_log $::env(LOG_DIR)/5_2_route.log
  set logged ""
  if {[file exists $route_log]} {
    set log_channel [open $route_log r]
    foreach {match count} [regexp -all -inline {Number of violations = (\d+)} [read $log_channel]] {
      set logged $count
    }
    close $log_channel
  }
  if {$logged eq ""} {
    lappend failures "no violation count in the router log"
  } elseif {$logged > $violations} {
    set violations $logged
  }

  set channel [open $report a]
  puts $channel "unrouted nets $unrouted"
  puts $channel "router violations $violations"
  close $channel
  if {$unrouted > 0} {
    lappend failures "$unrouted unrouted nets"
  }
  if {$violations > 0} {
    lappend failures "$violations router violations"
  }
  foreach corner {WC BC} {
    foreach check {max min} {
      if {[dict get $slack $corner $check] < 0} {
        lappend failures "negative $check slack at $corner"
      }
    }
  }
} elseif {[dict get $slack WC max] < 0} {
  lappend failures "negative setup slack at WC"
}

puts [exec head -5 $report]
if {[llength $failures] > 0} {
  puts "timing $stage failed: [join $failures {, }]"
  exit 1
}
exit 0

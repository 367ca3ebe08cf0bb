# usage: the flow's run target with RUN_SCRIPT set to this file and TIMING_STAGE=synth or final

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(TIMING_STAGE)
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set report $reports/timing_$stage.rpt
set failures {}

if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # before placement the reset nets are unbuffered, so only data pins are
  # timed. The synchronizer output into the retiming flops is a data path and
  # stays timed. The layout times the reset pins as well.
  set ::sta_recovery_removal_checks_enabled 0
  set_false_path -from [get_ports rst_ni]
} elseif {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $results/6_final.spef
} else {
  error "TIMING_STAGE must be synth or final"
}

# standard cells and their area without fill and tap cells, macros by name,
# and the share of the core that both take
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
set macro_area 0.0
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
    set macro_area [expr {$macro_area + $inst_area}]
  } elseif {![is_physical_only_master $master]} {
    incr cells
    set area [expr {$area + $inst_area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
if {$core_area > 0} {
  set utilization [format "%.1f %%" [expr {100.0 * ($area + $macro_area) / $core_area}]]
} elseif {$stage eq "synth"} {
  set utilization "none before floorplan"
} else {
  lappend failures "no core area"
  set utilization "unknown"
}

set slack [dict create]
foreach corner {WC BC} {
  foreach check {max min} {
    set value [sta::worst_slack -$check -corner $corner]
    if {abs($value) > 1e6} {
      lappend failures "no $check path timed at $corner"
    }
    dict set slack $corner $check $value
  }
}

set summary [list "design $::env(DESIGN_NAME) $::env(DESIGN_NICKNAME) stage $stage"]
set macro_list {}
dict for {name count} $macros {
  lappend macro_list "$count $name"
}
lappend summary [format "cells %d area %.1f um2 macros %s" $cells $area \
  [expr {[llength $macro_list] > 0 ? [join $macro_list {, }] : "none"}]]
lappend summary [format "core %.1f um2 macro area %.1f um2 utilization %s" $core_area \
  $macro_area $utilization]
set worst [lindex [find_timing_paths -path_delay max -corner WC -sort_by_slack] 0]
if {$worst ne ""} {
  set path [$worst path]
  lappend summary [format "WC worst path %s to %s, arrival %.1f ps" \
    [get_full_name [[$path start_path] pin]] [get_full_name [$path pin]] \
    [sta::time_sta_ui [$path arrival]]]
} else {
  lappend failures "no constrained path"
}
foreach corner {WC BC} {
  lappend summary [format "%s setup %.1f ps hold %.1f ps" $corner \
    [dict get $slack $corner max] [dict get $slack $corner min]]
}

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

# every step log of the flow ends with its wall time and peak memory
proc read_step_logs {directory stage} {
  set seconds 0.0
  set peak 0
  set errors {}
  set pattern [expr {$stage eq "synth" ? {1_*.log} : {[1-6]_*.log}}]
  set logs [lsort [glob -nocomplain -directory $directory $pattern]]
  if {[llength $logs] == 0} {
    lappend errors "no step log in $directory"
  }
  foreach log $logs {
    set lines [regexp -all -inline -line {^Elapsed time: .*$} [read_text $log]]
    if {[llength $lines] != 1
        || ![regexp {^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..* Peak memory: (\d+)KB\.$} \
              [lindex $lines 0] -> hours minutes step_seconds memory]} {
      lappend errors "no run time and peak memory in [file tail $log]"
      continue
    }
    if {$hours eq ""} {
      set hours 0
    }
    # a field such as 08 is read as decimal, not octal
    scan "$hours $minutes $step_seconds" "%d %d %f" hours minutes step_seconds
    set seconds [expr {$seconds + 3600 * $hours + 60 * $minutes + $step_seconds}]
    set peak [expr {max($peak, $memory)}]
  }
  return [list [llength $logs] $seconds $peak $errors]
}

lassign [read_step_logs $::env(LOG_DIR) $stage] steps seconds peak errors
lappend failures {*}$errors
lappend summary [format "run time %d s over %d steps, peak memory %.2f GB" \
  [expr {round($seconds)}] $steps [expr {$peak / 1048576.0}]]

# the flow's final report, section by section. Every section must be known,
# the counted ones must parse line by line, and the ones the sign-off needs
# must be present.
proc read_final_report {file} {
  set counted {
    report_tns {^tns (max|min) (\S+)$}
    report_wns {^wns (max|min) (\S+)$}
    report_worst_slack {^worst slack (max|min) (\S+)$}
    setup_violation_count {^setup violation count (\d+)$}
    hold_violation_count {^hold violation count (\d+)$}
    max_slew_violation_count {^max slew violation count (\d+)$}
    max_fanout_violation_count {^max fanout violation count (\d+)$}
    max_cap_violation_count {^max cap violation count (\d+)$}
  }
  set listed {
    {report_clock_min_period} {report_clock_skew} {report_checks -path_delay min}
    {report_checks -path_delay max} {report_checks -unconstrained}
    {report_check_types -max_slew -max_cap -max_fanout -violators}
    {report_checks -path_delay max reg to reg} {report_checks -path_delay min reg to reg}
    {max_slew_check_slack} {max_slew_check_limit} {max_slew_check_slack_limit}
    {max_fanout_check_slack} {max_fanout_check_limit} {max_fanout_check_slack_limit}
    {max_capacitance_check_slack} {max_capacitance_check_limit}
    {max_capacitance_check_slack_limit} {critical path target clock latency max path}
    {critical path target clock latency min path}
    {critical path source clock latency min path} {critical path delay}
    {critical path slack} {slack div critical path delay} {report_power}
  }
  set values [dict create]
  set errors {}
  set section ""
  set lines [split [read_text $file] "\n"]
  set count [llength $lines]
  for {set i 0} {$i < $count} {incr i} {
    set line [lindex $lines $i]
    if {[regexp {^=+$} $line]} {
      set header [lindex $lines [expr {$i + 1}]]
      if {![regexp {^finish (.+)$} $header -> section]
          || ![regexp {^-+$} [lindex $lines [expr {$i + 2}]]]} {
        lappend errors "line [expr {$i + 2}] of [file tail $file] is not a section header: $header"
        set section ""
      } elseif {![dict exists $counted $section] && $section ni $listed} {
        lappend errors "unknown section $section in [file tail $file]"
      }
      dict set values $section {}
      incr i 2
      continue
    }
    if {[string trim $line] eq ""} {
      continue
    }
    if {$section eq ""} {
      lappend errors "line [expr {$i + 1}] of [file tail $file] is outside a section: $line"
    } elseif {[dict exists $counted $section]} {
      set fields [regexp -inline [dict get $counted $section] $line]
      if {$fields eq "" || ![string is double -strict [lindex $fields end]]} {
        lappend errors "line [expr {$i + 1}] of [file tail $file] does not parse: $line"
      } else {
        dict lappend values $section [lrange $fields 1 end]
      }
    }
  }
  dict for {section pattern} $counted {
    if {![dict exists $values $section] || [dict get $values $section] eq ""} {
      lappend errors "section $section missing from [file tail $file]"
    }
  }
  return [list $values $errors]
}

# every line of the router's violation report is one of these, and each
# violation opens with its type
proc read_drc_report {file} {
  set violations 0
  set errors {}
  set number 0
  foreach line [split [read_text $file] "\n"] {
    incr number
    if {[regexp {^\s*violation type: } $line]} {
      incr violations
    } elseif {[string trim $line] ne ""
              && ![regexp {^\s*srcs: } $line]
              && ![regexp {^\s*bbox = .* on Layer \S+} $line]
              && ![regexp {^\s*(comment|congestion information): } $line]} {
      lappend errors "line $number of [file tail $file] does not parse: $line"
    }
  }
  return [list $violations $errors]
}

if {$stage eq "final"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }

  set violations 0
  set drc $reports/5_route_drc.rpt
  if {![file exists $drc]} {
    lappend failures "no router violation report"
  } else {
    lassign [read_drc_report $drc] violations errors
    lappend failures {*}$errors
  }

  # the router log gives the count left after its last iteration
  set route_log $::env(LOG_DIR)/5_2_route.log
  set logged ""
  if {[file exists $route_log]} {
    foreach {match number} [regexp -all -inline {Number of violations = (\d+)} [read_text $route_log]] {
      set logged $number
    }
  }
  if {$logged eq ""} {
    lappend failures "no violation count in the router log"
  } elseif {$logged > $violations} {
    set violations $logged
  }

  set finish $reports/6_finish.rpt
  set flow [dict create]
  if {![file exists $finish]} {
    lappend failures "no final report from the flow"
  } else {
    lassign [read_final_report $finish] flow errors
    lappend failures {*}$errors
  }

  lappend summary "unrouted nets $unrouted" "router violations $violations"

  if {$unrouted > 0} {
    lappend failures "$unrouted unrouted nets"
  }
  if {$violations > 0} {
    lappend failures "$violations router violations"
  }
  foreach section {setup_violation_count hold_violation_count max_slew_violation_count
                   max_fanout_violation_count max_cap_violation_count} {
    if {[dict exists $flow $section]} {
      foreach entry [dict get $flow $section] {
        if {[lindex $entry end] > 0} {
          lappend failures "flow $section [lindex $entry end]"
        }
      }
    }
  }
  if {[dict exists $flow report_worst_slack]} {
    foreach entry [dict get $flow report_worst_slack] {
      if {[lindex $entry end] < 0} {
        lappend failures "flow worst slack [lindex $entry 0] [lindex $entry end]"
      }
    }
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

set channel [open $report w]
puts $channel [join $summary "\n"]
close $channel
report_checks -path_delay max -corner WC -group_path_count 3 -fields {fanout} \
  -digits 1 >> $report
report_checks -path_delay min -corner BC -fields {fanout} -digits 1 >> $report

# worst path inside the unit, away from the port budgets
report_checks -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -fields {fanout} -digits 1 >> $report

set channel [open $report a]
if {$stage eq "final"} {
  dict for {section entries} $flow {
    foreach entry $entries {
      puts $channel "flow $section [join $entry { }]"
    }
  }
}
if {[llength $failures] > 0} {
  puts $channel [join $failures "\n"]
}
close $channel

puts [join $summary "\n"]
if {[llength $failures] > 0} {
  set shown [lrange $failures 0 9]
  if {[llength $failures] > 10} {
    lappend shown "[expr {[llength $failures] - 10}] more in [file tail $report]"
  }
  puts "timing $stage failed: [join $shown {, }]"
  exit 1
}
exit 0

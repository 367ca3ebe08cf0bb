# worst setup path at WC from FROM (input ports, or cells) to each endpoint of a synthesized unit
# usage: make -C syn paths UNIT=<module> PARAMS='<name> <value>' FROM=<ports or cells> [TO=<ports>]

source $::env(SCRIPTS_DIR)/load.tcl

load_design 1_synth.odb 1_synth.sdc

# same exceptions as the synthesis timing
set ::sta_recovery_removal_checks_enabled 0
set_false_path -from [get_ports rst_ni]

# FROM names input ports, or cells where no port matches
set from [get_ports -quiet $::env(FROM)]
if {[llength $from] == 0} {
  set from [get_cells -quiet -hierarchical $::env(FROM)]
}
if {[llength $from] == 0} {
  puts "nothing named $::env(FROM) in $::env(DESIGN_NAME)"
  exit 1
}
set limits [list -from $from]
if {[info exists ::env(TO)] && $::env(TO) ne ""} {
  set to [get_ports -quiet $::env(TO)]
  if {[llength $to] == 0} {
    puts "no port named $::env(TO) in $::env(DESIGN_NAME)"
    exit 1
  }
  lappend limits -to $to
}

# worst setup path to each endpoint, worst endpoints first
set ends [find_timing_paths {*}$limits -path_delay max -corner WC -sort_by_slack \
  -group_path_count 100000 -endpoint_path_count 1]
if {[llength $ends] == 0} {
  puts "no constrained path from $::env(FROM) at WC"
  exit 1
}
puts "WC setup paths: [llength $ends] endpoints"
foreach end $ends {
  puts [format "%10.1f ps  %s" [sta::time_sta_ui [$end slack]] [get_full_name [$end pin]]]
}
report_checks {*}$limits -path_delay max -corner WC -fields {fanout} -digits 1
exit 0

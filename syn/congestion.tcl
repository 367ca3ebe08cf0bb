# usage: openroad -no_init -exit syn/congestion.tcl, with ODB set to the database that the global router read and REPORT to one of its congestion-<iteration>.rpt

read_db $::env(ODB)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set buffer_pattern {^(BUF|INV|CKINV|HB)}

proc microns {value} {
  global dbu
  return [expr {double($value) / $dbu}]
}

proc bus {name} {
  regsub -all {\\?\[[0-9]+\\?\]} [string map {\\ {}} $name] {} name
  regsub {\$.*$} $name {} name
  return $name
}

# macro outlines and core
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set box [$inst getBBox]
    lappend macros [list [string map {\\ {}} [$inst getName]] \
      [microns [$box xMin]] [microns [$box yMin]] [microns [$box xMax]] [microns [$box yMax]]]
  }
}
set nets [dict create]
foreach net [$block getNets] {
  dict set nets [$net getName] $net
}
set core [$block getCoreArea]
set core_box [list [microns [$core xMin]] [microns [$core yMin]] [microns [$core xMax]] \
  [microns [$core yMax]]]

# a point over a macro, beside the nearest macro, or outside the core
proc region {x y} {
  global macros core_box
  lassign $core_box core_x0 core_y0 core_x1 core_y1
  if {$x < $core_x0 || $y < $core_y0 || $x > $core_x1 || $y > $core_y1} {
    return "outside the core"
  }
  set best ""
  set best_distance 1e30
  foreach macro $macros {
    lassign $macro name x0 y0 x1 y1
    if {$x >= $x0 && $x < $x1 && $y >= $y0 && $y < $y1} {
      return "over $name"
    }
    set dx [expr {$x < $x0 ? $x0 - $x : ($x > $x1 ? $x - $x1 : 0.0)}]
    set dy [expr {$y < $y0 ? $y0 - $y : ($y > $y1 ? $y - $y1 : 0.0)}]
    set distance [expr {max($dx, $dy)}]
    if {$distance < $best_distance} {
      set best_distance $distance
      if {$dx >= $dy} {
        set side [expr {$x < $x0 ? "west" : "east"}]
      } else {
        set side [expr {$y < $y0 ? "south" : "north"}]
      }
      set best "$side of $name"
    }
  }
  if {$best eq ""} {
    return "core without macros"
  }
  return $best
}

# the port, flop, gate or macro pin behind a net, through buffers and inverters
set root_cache [dict create]
proc net_root {net} {
  global root_cache buffer_pattern
  set key [$net getName]
  if {[dict exists $root_cache $key]} {
    return [dict get $root_cache $key]
  }
  if {[$net getSigType] eq "CLOCK"} {
    dict set root_cache $key "clock net"
    return "clock net"
  }
  set root "undriven"
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "INPUT"} {
      set root "port [bus [$bterm getName]]"
    }
  }
  foreach iterm [$net getITerms] {
    if {![$iterm isOutputSignal]} {
      continue
    }
    set inst [$iterm getInst]
    set master [$inst getMaster]
    if {[$master isBlock]} {
      set root "macro pin [bus [$inst getName]]/[bus [[$iterm getMTerm] getName]]"
    } elseif {[regexp $buffer_pattern [$master getName]]} {
      foreach input [$inst getITerms] {
        if {[$input isInputSignal] && [$input getNet] ne "NULL"} {
          dict set root_cache $key "loop"
          set root [net_root [$input getNet]]
        }
      }
    } else {
      set root "cell [bus [$inst getName]]"
    }
  }
  dict set root_cache $key $root
  return $root
}

proc add {name key value} {
  upvar $name table
  dict incr table $key $value
}

# report entries
set file [open $::env(REPORT)]
set lines [split [string trimright [read $file] "\n"] "\n"]
close $file
if {[llength $lines] % 4 != 0} {
  error "$::env(REPORT) has [llength $lines] lines, not four per entry"
}

set sums [dict create]
set regions [dict create]
set capacities [dict create]
set roots [dict create]
set distinct [dict create]
set unknown 0
set box_pattern {^\tbbox = \(([0-9.]+), ([0-9.]+)\) - \(([0-9.]+), ([0-9.]+)\) on Layer (\S+)$}
foreach {type_line source_line comment_line box_line} $lines {
  if {![regexp {^violation type: (Horizontal|Vertical) congestion$} $type_line -> direction]
      || ![regexp {^\tsrcs: (.*)$} $source_line -> sources]
      || ![regexp {^\tcomment: capacity:([0-9]+) usage:([0-9]+) overflow:(-?[0-9]+)$} \
             $comment_line -> capacity usage overflow]
      || ![regexp $box_pattern $box_line -> x0 y0 x1 y1 layer]} {
    error "entry does not parse: $type_line / $source_line / $comment_line / $box_line"
  }
  add sums "$direction edges" 1
  add sums "$direction overflow" $overflow
  add sums "$direction layer $layer" 1
  set place [region [expr {($x0 + $x1) / 2}] [expr {($y0 + $y1) / 2}]]
  add regions "$place|$direction edges" 1
  add regions "$place|$direction overflow" $overflow
  add regions "$place|total" $overflow
  add capacities "$direction|$capacity" $overflow
  foreach source [split $sources " "] {
    regsub {^net:} $source {} name
    if {![dict exists $nets $name]} {
      incr unknown
      continue
    }
    set root [net_root [dict get $nets $name]]
    add roots $root 1
    dict set distinct $root $name 1
  }
}

# tables
puts "report $::env(REPORT): [expr {[llength $lines] / 4}] entries"
foreach direction {Horizontal Vertical} {
  set edges [expr {[dict exists $sums "$direction edges"] ? [dict get $sums "$direction edges"] : 0}]
  set overflow [expr {$edges ? [dict get $sums "$direction overflow"] : 0}]
  set layers {}
  foreach key [dict keys $sums "$direction layer *"] {
    lappend layers [lindex $key end]
  }
  puts [format "%-10s %7d edges, overflow %7d, layers %s" $direction $edges $overflow $layers]
  # the database keeps 10,000 markers per category, and the router shuffles the edges first
  if {$edges == 10000} {
    puts "           this is the marker limit, so the entries are a random sample and the sums are lower bounds"
  }
}

puts "\noverflow by region"
puts [format "%-40s %9s %9s %9s %9s" region "H edges" "H ovf" "V edges" "V ovf"]
set order {}
foreach key [dict keys $regions "*|total"] {
  lappend order [list [lindex [split $key |] 0] [dict get $regions $key]]
}
foreach row [lsort -integer -decreasing -index 1 $order] {
  set place [lindex $row 0]
  set cells {}
  foreach column {"Horizontal edges" "Horizontal overflow" "Vertical edges" "Vertical overflow"} {
    set key "$place|$column"
    lappend cells [expr {[dict exists $regions $key] ? [dict get $regions $key] : 0}]
  }
  puts [format "%-40s %9d %9d %9d %9d" $place {*}$cells]
}

puts "\noverflow by edge capacity"
foreach direction {Horizontal Vertical} {
  set pairs {}
  foreach key [lsort -dictionary [dict keys $capacities "$direction|*"]] {
    lappend pairs "[lindex [split $key |] 1]:[dict get $capacities $key]"
  }
  puts "$direction $pairs"
}

puts "\nnets on overflowing edges by source, through buffers and inverters"
puts [format "%9s %7s  %s" crossings nets source]
set order {}
dict for {root count} $roots {
  lappend order [list $root $count]
}
foreach row [lsort -integer -decreasing -index 1 $order] {
  lassign $row root count
  puts [format "%9d %7d  %s" $count [dict size [dict get $distinct $root]] $root]
}
if {$unknown > 0} {
  puts "$unknown net names of the report are not in the database"
}

set start_ms [clock milliseconds]

proc fail {text} {
  puts stderr "error: $text"
  exit 1
}

# ARGUMENTS
# Every key is needed, each followed by its value.
if {[llength $argv] % 2 != 0} {
  fail "arguments must be key value pairs"
}
set arg [dict create {*}$argv]
foreach key {top params files sdc groups libs dont_use reset threads out} {
  if {![dict exists $arg $key]} {
    fail "missing argument $key"
  }
}
set out [dict get $arg out]
file mkdir $out/paths

# LIBRARIES
foreach lib [dict get $arg libs] {
  if {![file readable $lib]} {
    fail "library $lib cannot be read"
  }
  read_liberty $lib
}
set_dont_use [dict get $arg dont_use]
set_thread_count [dict get $arg threads]

# DESIGN
set sources {}
set list_file [open [dict get $arg files]]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file

set read_options [list -top [dict get $arg top] -ignore_assertions]
foreach param [dict get $arg params] {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options $sources

# Units stay modules so that area can be told by unit.
set_keep_hierarchy -all
set_design_rules -same_polarity
set_reset_inputs [dict get $arg reset]
read_sdc [dict get $arg sdc]

synthesize

# NETLIST AND TOOL REPORTS
write_netlist $out/netlist.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_estimate > $out/estimate.rpt

# FIGURES
# One record a line with fields by tab, for the report script.
set figures [open $out/figures.tsv w]

proc figure {args} {
  puts $::figures [join $args "\t"]
}

figure build [join [dict get $arg params] " "]
figure period [get_property [lindex [all_clocks] 0] period]

# AREA AND FLOPS BY UNIT
# Cells outside every unit instance belong to the top.
proc unit_of {name} {
  set cut [string first / $name]
  if {$cut < 0} {
    return top
  }
  return [string range $name 0 [expr {$cut - 1}]]
}

set cell_count 0
set total_area 0.0
set unit_area [dict create]
set unit_flops [dict create]
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  set area [get_property $cell area]
  dict incr unit_flops $unit 0
  if {![dict exists $unit_area $unit]} {
    dict set unit_area $unit 0.0
  }
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + $area}]
  set total_area [expr {$total_area + $area}]
  incr cell_count
}

set registers [dict create]
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  dict set registers $name $cell
  dict incr unit_flops [unit_of $name]
}

figure cells $cell_count
figure registers [dict size $registers]
figure area_total [format %.3f $total_area]
foreach unit [lsort [dict keys $unit_area]] {
  figure unit $unit [format %.3f [dict get $unit_area $unit]] [dict get $unit_flops $unit]
}

# LAYOUT ESTIMATE
# The estimate report holds the latest path of each kind (register or port to register
# or port), timed with estimated wires, clock tree and port buffers.
set estimate_file [open $out/estimate.rpt]
set estimate {}
foreach line [split [read $estimate_file] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+):.* slack (-?[0-9.]+)} $line -> from to slack]} {
    if {[llength $estimate] == 0 || $slack < [lindex $estimate 0]} {
      set estimate [list $slack $from $to]
    }
  }
}
close $estimate_file
if {[llength $estimate] == 0} {
  fail "the estimate report holds no path"
}
figure estimate {*}$estimate

# PATH GROUPS
# A pattern with a slash names registers by their full name, else top-level ports.
proc points {patterns} {
  set found {}
  foreach pattern $patterns {
    if {[string first / $pattern] >= 0} {
      set names [lsearch -all -inline -glob [dict keys $::registers] $pattern]
      foreach name $names {
        lappend found [dict get $::registers $name]
      }
    } else {
      set names [get_ports -quiet $pattern]
      set found [concat $found $names]
    }
    if {[llength $names] == 0} {
      fail "path pattern $pattern matches nothing"
    }
  }
  return $found
}

proc through_nets {patterns} {
  set found {}
  foreach pattern $patterns {
    set nets [get_nets -quiet $pattern]
    if {[llength $nets] == 0} {
      fail "through pattern $pattern matches no net"
    }
    set found [concat $found $nets]
  }
  return $found
}

source [dict get $arg groups]

dict for {group spec} $path_groups {
  set options {}
  if {[llength [dict get $spec from]] > 0} {
    lappend options -from [points [dict get $spec from]]
  }
  if {[llength [dict get $spec through]] > 0} {
    lappend options -through [through_nets [dict get $spec through]]
  }
  if {[llength [dict get $spec to]] > 0} {
    lappend options -to [points [dict get $spec to]]
  }
  set report $out/paths/$group.rpt
  report_checks {*}$options > $report

  # A register start counts its clock-to-output arc, which is not a level.
  set report_file [open $report]
  set endpoint ""
  set startpoint ""
  set slack ""
  set arcs 0
  foreach line [split [read $report_file] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> endpoint slack]} {
      continue
    }
    if {[regexp {^Startpoint (\S+),} $line -> startpoint]} {
      continue
    }
    if {[string first " -> " $line] >= 0} {
      incr arcs
    }
  }
  close $report_file
  if {$slack eq "" || $startpoint eq "" || $arcs == 0} {
    fail "no timed path for group $group"
  }
  set levels [expr {[llength [get_ports -quiet $startpoint]] > 0 ? $arcs : $arcs - 1}]
  figure path $group $slack $levels $startpoint $endpoint [dict get $spec title]
}

# HOLD
figure hold none "synthesis times setup and recovery only, so hold is first timed in layout"

figure seconds [format %.1f [expr {([clock milliseconds] - $start_ms) / 1000.0}]]
close $figures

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
set arg [dict create seed 0 {*}$argv]
foreach key {top params files sdc groups libs dont_use clock_gate reset threads out} {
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

# The clock gate cell is placed by rmr_clock_gate under the define below, so the
# bar on inferred gates in dont_use leaves it alone.
set clock_gate [dict get $arg clock_gate]
if {[llength [get_lib_cells -quiet $clock_gate]] != 1} {
  fail "clock gate cell $clock_gate is not in the libraries"
}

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

set read_options [list -top [dict get $arg top] -ignore_assertions -define RMR_CLOCK_GATE_CELL=$clock_gate]
foreach param [dict get $arg params] {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options $sources

# Units stay modules so that area can be told by unit.
set_keep_hierarchy -all
set_design_rules -same_polarity
set_reset_inputs [dict get $arg reset]
read_sdc [dict get $arg sdc]

# The stages lead from the RTL to the netlist and guide the equivalence check.
# They leave the netlist as it would be without them. A seed other than 0 draws
# another order of the gates, to see how much a figure owes to the draw.
synthesize -stages $out/stages -seed [dict get $arg seed]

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
set unit_macro_area [dict create]
set unit_macros [dict create]
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  set area [get_property $cell area]
  dict incr unit_flops $unit 0
  if {![dict exists $unit_area $unit]} {
    dict set unit_area $unit 0.0
  }
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + $area}]
  if {[get_property $cell is_macro]} {
    if {![dict exists $unit_macro_area $unit]} {
      dict set unit_macro_area $unit 0.0
    }
    dict set unit_macro_area $unit [expr {[dict get $unit_macro_area $unit] + $area}]
    dict incr unit_macros $unit
  }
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
# RAM macros within each unit's area, for units that have any
foreach unit [lsort [dict keys $unit_macro_area]] {
  figure unit_macros $unit [format %.3f [dict get $unit_macro_area $unit]] [dict get $unit_macros $unit]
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

# ENDPOINT REPORTS
# A report in the end format names its endpoints one a line, or says that it found none.
proc endpoints {file_name} {
  set found {}
  set none 0
  set report_file [open $file_name]
  foreach line [split [read $report_file] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> endpoint slack startpoint]} {
      lappend found [list $slack $startpoint $endpoint]
    } elseif {$line eq "no path is found"} {
      set none 1
    } elseif {$line ne ""} {
      fail "unexpected line in $file_name: $line"
    }
  }
  close $report_file
  if {[llength $found] == 0 && !$none} {
    fail "$file_name names no endpoint and does not say that none was found"
  }
  return $found
}

# CLOCK GATES
# The enable of each gate has the setup check of the cell against the rising clock. The
# test pins are tied, so the enables are the only timed inputs of the gates.
set gates [get_cells -quiet -filter "ref_name == $clock_gate" *]
figure clock_gates [llength $gates] $clock_gate
if {[llength $gates] > 0} {
  set gate_inputs [get_pins -quiet -of_objects $gates -filter "direction == input"]
  report_checks -to $gate_inputs -path_count [llength $gates] -format end > $out/clock_gates.rpt
  set checks [endpoints $out/clock_gates.rpt]
  if {[llength $checks] != [llength $gates]} {
    fail "[llength $checks] clock-gating checks are timed for [llength $gates] gates"
  }
  foreach check $checks {
    figure gate_check {*}$check
  }
  report_checks -to $gate_inputs > $out/paths/clock_gate.rpt
}

# PORT TO PORT
# Every path from an input to an output without a flop, one line per output bit.
set outputs [get_ports -quiet -filter "direction == output" *]
report_checks -from [all_inputs] -to $outputs -path_count [llength $outputs] -format end > $out/port_to_port.rpt
set feedthroughs [endpoints $out/port_to_port.rpt]
figure port_to_port [llength $feedthroughs]
foreach path $feedthroughs {
  figure feedthrough {*}$path
}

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

# RESET TO OUTPUTS
# The constraints cut the reset, so it is timed to the outputs here, after every other report.
unset_path_exceptions -from [get_ports [dict get $arg reset]]
report_checks -from [get_ports [dict get $arg reset]] -to $outputs -path_count [llength $outputs] -format end \
  > $out/reset_to_port.rpt
set reset_paths [endpoints $out/reset_to_port.rpt]
figure reset_to_port [llength $reset_paths]
foreach path $reset_paths {
  figure feedthrough {*}$path
}

# HOLD
figure hold none "synthesis times setup and recovery only, so hold is first timed in layout"

figure seconds [format %.1f [expr {([clock milliseconds] - $start_ms) / 1000.0}]]
close $figures

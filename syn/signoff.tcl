source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures 0
set block [ord::get_db_block]

# SIZE
# Fill and tap cells are not counted.
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] eq "CORE_WELLTAP" } {
    continue
  }
  incr cells
}
set die [$block getDieArea]
set microns [$block getDbUnitsPerMicron]
puts "cells: $cells"
puts [format "die area: %.0f um2" [expr { double([$die dx]) * [$die dy] / $microns / $microns }]]

# ROUTING
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ne "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts "routed signal nets: [expr { $nets - $unrouted }] of $nets"
puts "unrouted signal nets: $unrouted"
if { $unrouted > 0 } {
  incr failures
}

# The router's report and its metrics must both exist. A missing file is a
# failure, not a clean result.
proc read_text { path } {
  if { ![file exists $path] } {
    puts "missing $path"
    return ""
  }
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

set drc_count [regexp -all -line {^\s*violation type} \
  [read_text $::env(REPORTS_DIR)/5_route_drc.rpt]]
if { ![regexp {"detailedroute__route__drc_errors": *([0-9]+)} \
  [read_text $::env(LOG_DIR)/5_2_route.json] -> metric_count] } {
  set metric_count -1
}
if { $metric_count < 0 || ![file exists $::env(REPORTS_DIR)/5_route_drc.rpt] } {
  incr failures
} elseif { $metric_count > $drc_count } {
  set drc_count $metric_count
}
puts "router DRC violations: $drc_count"
if { $drc_count > 0 } {
  incr failures
}

# CLOCK LATENCY
# The port delays are taken from the clock at one flip-flop, which must lie
# within the spread of the design's own tree at each corner.
if { [regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} \
  [read_text $::env(RESULTS_DIR)/6_final.sdc] -> reference] } {
  puts "port delays taken from $reference"
}
foreach corner $::env(CORNERS) {
  puts "clock latency at $corner"
  report_clock_latency -scenes $corner -digits 1
}

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts [format "corner %s: setup %.1f ps, hold %.1f ps" $corner $setup $hold]
  if { $setup < 0 || $hold < 0 } {
    incr failures
    report_checks -scenes $corner -path_delay min_max -format summary -group_path_count 10
  }
}

if { $failures > 0 } {
  puts "pnr $::env(DESIGN_NAME): FAIL"
  exit 1
}
puts "pnr $::env(DESIGN_NAME): PASS"

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
if { [info exists ::env(BZ_BLOCK_MODELS)] } {
  foreach model $::env(BZ_BLOCK_MODELS) {
    read_liberty $model
  }
}

read_verilog $::env(BZ_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# SLOW CORNER SETUP
puts "design $::env(DESIGN_NAME) ($::env(FLOW_VARIANT)) at the slow corner"
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -format summary -group_path_count 20 -endpoint_path_count 1
report_checks -path_delay max -fields {fanout cap slew} -digits 1

# Paths between ports carry the assumed SoC budgets, so the internal paths are
# listed on their own.
puts "register to register"
report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -format summary -group_path_count 10

# Feedthroughs add to the neighbouring units' paths at the top level.
puts "input to output"
report_checks -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] \
  -format summary -group_path_count 10 -endpoint_path_count 1

puts "failing paths"
report_checks -path_delay max -slack_max 0 -format end -group_path_count 1000 \
  -endpoint_path_count 1

# PATHS THROUGH BLOCK MODELS
# A combinational arc of a block model joins a path of the block that drives
# it to a path of the block it drives. For every block output that such an
# arc reaches, the worst path through it is listed with the number of arcs it
# crosses.
if { [info exists ::env(BZ_BLOCK_MODELS)] && $::env(BZ_BLOCK_MODELS) ne "" } {
  set model_cells {}
  foreach model $::env(BZ_BLOCK_MODELS) {
    lappend model_cells [file rootname [file tail $model]]
  }

  set through_pins {}
  foreach inst [get_cells *] {
    if { [lsearch -exact $model_cells [get_property $inst ref_name]] < 0 } {
      continue
    }
    foreach edge [lindex [get_timing_edges -of_objects $inst] 0] {
      if { [$edge role] eq "combinational" } {
        dict set through_pins [get_full_name [$edge to_pin]] 1
      }
    }
  }
  puts "block outputs behind a combinational arc: [dict size $through_pins]"

  set rows {}
  foreach name [dict keys $through_pins] {
    foreach path_end [find_timing_paths -through [get_pins $name] -path_delay max] {
      set pins [lreverse [[$path_end path] pins]]
      set crossed {}
      foreach pin $pins {
        if { [dict exists $through_pins [get_full_name $pin]] } {
          lappend crossed [get_full_name $pin]
        }
      }
      set key "[get_full_name [lindex $pins 0]] [get_full_name [$path_end pin]]"
      if { ![dict exists $rows $key] } {
        dict set rows $key [list [expr { [$path_end slack] * 1e12 }] \
          [get_full_name [lindex $pins 0]] [get_full_name [$path_end pin]] $crossed]
      }
    }
  }

  puts "paths through block models"
  puts [format "%9s  %-7s  %s" slack arcs "startpoint, outputs crossed, endpoint"]
  foreach row [lsort -real -index 0 [dict values $rows]] {
    lassign $row slack start end crossed
    puts [format "%9.1f  %-7d  %s -> %s -> %s" $slack [llength $crossed] $start \
      [join $crossed " -> "] $end]
  }
}

# BLOCK MODEL
if { [info exists ::env(BZ_TIMING_MODEL)] && $::env(BZ_TIMING_MODEL) ne "" } {
  write_timing_model -library_name $::env(DESIGN_NAME)_lib $::env(BZ_TIMING_MODEL)
}

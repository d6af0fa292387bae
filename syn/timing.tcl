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

# BLOCK MODEL
if { [info exists ::env(BZ_TIMING_MODEL)] } {
  write_timing_model -library_name $::env(DESIGN_NAME)_lib $::env(BZ_TIMING_MODEL)
}

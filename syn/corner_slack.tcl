# Layout slack at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(SOL_STAGE_ODB) $::env(SOL_STAGE_SDC)

# Time the built clock tree from the clock tree stage on
set stage [file rootname $::env(SOL_STAGE_ODB)]
if { [string index $stage 0] >= 4 } {
  set_propagated_clock [all_clocks]
}

# Take the extracted wires of the final layout, else estimate them from placement
set spef $::env(RESULTS_DIR)/6_final.spef
if { [string match "6_*" $stage] && [file exists $spef] } {
  read_spef $spef
  set wires "extracted"
} else {
  estimate_parasitics -placement
  set wires "placement estimate"
}

# Report worst and total negative slack
puts "corner_slack: $stage, $wires"
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  set hold_tns [total_negative_slack -min -corner $corner]
  puts [format "corner_slack: %-3s setup %9.1f ps (tns %12.1f)  hold %9.1f ps (tns %12.1f)" \
    $corner $setup $setup_tns $hold $hold_tns]
}

# Report the tree's insertion delay at each corner
if { [string index $stage 0] >= 4 } {
  foreach corner $::env(CORNERS) {
    puts "corner_slack: $corner clock latency"
    report_clock_latency -corner $corner -digits 1
  }
}

# Show the worst path of each kind
report_checks -path_delay max -group_path_count 1 -format end
report_checks -path_delay min -group_path_count 1 -format end
report_checks -path_delay max -fields {fanout} -digits 1
report_checks -path_delay min -fields {fanout} -digits 1

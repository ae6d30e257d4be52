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

# Count the pins over their slew and load limits at each corner, on routed wires
if { $wires eq "extracted" } {
  foreach corner $::env(CORNERS) {
    foreach check {max_slew max_capacitance} {
      set file $::env(REPORTS_DIR)/${stage}_${corner}_${check}.rpt
      report_check_types -$check -violators -corner $corner -digits 1 > $file
      set stream [open $file]
      set over [regexp -all -line {VIOLATED} [read $stream]]
      close $stream
      report_check_types -$check -corner $corner -digits 1
      puts [format "corner_slack: %-3s %s %d pins over the limit" $corner $check $over]
    }
  }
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

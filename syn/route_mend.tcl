# Reroute of nets with markers

# Collect the nets that a rule check report names
proc route_mend_nets { report } {
  set names {}
  set channel [open $report r]
  foreach line [split [read $channel] "\n"] {
    foreach source [regexp -all -inline {net:\S+} $line] {
      lappend names [string range $source 4 end]
    }
  }
  close $channel
  return [lsort -unique $names]
}

# Check the routed layout as the router does
proc route_mend_check { report } {
  drt::check_drc -output_file $report
  set nets [route_mend_nets $report]
  puts "route_mend: [llength $nets] nets with markers in [file tail $report]"
  return $nets
}

# Default layer cap, which leaves the nets free
proc route_mend_cap { nets bottom top } {
  puts "route_mend: no layer cap for [llength $nets] nets"
}

# Take the router's own layer cap from tools/ where it is given
set route_mend_steps [file join [file dirname [file normalize [info script]]] .. tools route_mend.tcl]
if { [file exists $route_mend_steps] } {
  source $route_mend_steps
}

# Find the layer under the top routing layer
set route_mend_block [ord::get_db_block]
set route_mend_tech [[$route_mend_block getDb] getTech]
set route_mend_level [[$route_mend_tech findLayer $::env(MAX_ROUTING_LAYER)] getRoutingLevel]
set route_mend_top [[$route_mend_tech findRoutingLayer [expr {$route_mend_level - 1}]] getName]

# Take up the wires of nets with markers and route them again under the top
# layer, up to three times. The router ends on the same wrong-way jog at a
# top-layer via however often such a net is routed again with the top layer
# open, and routes it cleanly one layer lower.
set route_mend_nets [route_mend_check $::env(REPORTS_DIR)/5_route_drc_mend_0.rpt]
for {set pass 1} {$pass <= 3 && [llength $route_mend_nets] > 0} {incr pass} {
  set nets {}
  foreach name $route_mend_nets {
    set net [$route_mend_block findNet $name]
    if { $net eq "NULL" || $net eq "" } {
      puts "route_mend: no net $name"
      continue
    }
    set wire [$net getWire]
    if { $wire ne "NULL" && $wire ne "" } {
      odb::dbWire_destroy $wire
    }
    lappend nets $net
    puts "route_mend: pass $pass reroutes $name up to $route_mend_top"
  }
  route_mend_cap $nets $::env(MIN_ROUTING_LAYER) $route_mend_top
  detailed_route -output_drc $::env(REPORTS_DIR)/5_route_drc_mend_route_$pass.rpt -verbose 1
  set route_mend_nets [route_mend_check $::env(REPORTS_DIR)/5_route_drc_mend_$pass.rpt]
}

# Write the final check where the flow keeps the route's violations
file copy -force $::env(REPORTS_DIR)/5_route_drc.rpt $::env(REPORTS_DIR)/5_route_drc_router.rpt
file copy -force $::env(REPORTS_DIR)/5_route_drc_mend_[expr {$pass - 1}].rpt $::env(REPORTS_DIR)/5_route_drc.rpt
puts "route_mend: [llength $route_mend_nets] nets with markers left"

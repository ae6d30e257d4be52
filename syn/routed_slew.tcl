# Slew repair on the routed wires

proc routed_slew_extract { } {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/5_2_route_slew.spef
  write_spef $spef
  read_spef $spef
  file delete $spef
}

proc routed_slew_report { when } {
  set slew [sta::max_slew_violation_count]
  set load [sta::max_capacitance_violation_count]
  puts "routed slew: $slew pins over their slew limit and $load over their\
    capacitance limit $when"
  return [expr { $slew + $load }]
}

proc routed_slew_cells { } {
  set cells [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    dict set cells [$inst getName] \
      [list [[$inst getMaster] getName] [$inst getOrigin] [$inst getOrient]]
  }
  return $cells
}

# Collect the nets of every cell that the repair added or resized, or that the
# legalizer moved
proc routed_slew_touched_nets { before } {
  set nets [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    set name [$inst getName]
    set now [list [[$inst getMaster] getName] [$inst getOrigin] [$inst getOrient]]
    if { [dict exists $before $name] && [dict get $before $name] eq $now } {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if { $net eq "NULL" || $net eq "" } {
        continue
      }
      if { [$net getSigType] in {POWER GROUND} } {
        continue
      }
      dict set nets [$net getName] $net
    }
  }
  return [dict values $nets]
}

proc routed_slew_pass { pass } {
  routed_slew_extract
  if { [routed_slew_report "on the routed wires (pass $pass)"] == 0 } {
    return 0
  }
  set before [routed_slew_cells]

  # Buffer and resize on the extracted wires
  global_route -start_incremental
  repair_design_helper

  # Legalize the new cells and update their global routes
  detailed_placement
  global_route -end_incremental \
    -congestion_report_file $::env(REPORTS_DIR)/congestion_routed_slew_$pass.rpt

  # Take up the wires of every touched net and route them again
  set nets [routed_slew_touched_nets $before]
  set wires 0
  foreach net $nets {
    set wire [$net getWire]
    if { $wire ne "NULL" && $wire ne "" } {
      odb::dbWire_destroy $wire
      incr wires
    }
  }
  puts "routed slew: [llength $nets] nets touched, $wires wires taken up (pass $pass)"
  detailed_route {*}$::all_args
  return 1
}

# Repair twice at most, because the new routes can raise a net that the first
# pass left under its limit.
set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
for { set pass 1 } { $pass <= 2 } { incr pass } {
  if { ![routed_slew_pass $pass] } {
    break
  }
}
if { $pass > 2 } {
  routed_slew_extract
  routed_slew_report "after the repair"
}

# Route the nets of the router's last violations again
source [file join [file dirname [info script]] routed_drc.tcl]

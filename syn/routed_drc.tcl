# Re-route of the router's last violations

# Read the violations of the last detailed route from its report
proc routed_drc_violations { report } {
  set violations {}
  if { ![file exists $report] } {
    puts "routed drc: no report $report to read the violations from"
    return $violations
  }
  set stream [open $report]
  set text [read $stream]
  close $stream
  foreach line [split $text "\n"] {
    if { [regexp {^\s*violation type:\s*(.*\S)} $line -> type] } {
      lappend violations [dict create type $type nets {} layer "" box {}]
      continue
    }
    if { $violations eq {} } {
      continue
    }
    set violation [lindex $violations end]
    if { [regexp {^\s*srcs:(.*)} $line -> sources] } {
      foreach source [regexp -all -inline {\S+} $sources] {
        if { [regexp {^net:(.+)$} $source -> net] } {
          dict lappend violation nets $net
        }
      }
    } elseif { [regexp {bbox = \(([-0-9.]+), ([-0-9.]+)\) - \(([-0-9.]+), ([-0-9.]+)\) on Layer (\S+)} \
        $line -> x1 y1 x2 y2 layer] } {
      dict set violation box [list $x1 $y1 $x2 $y2]
      dict set violation layer $layer
    }
    lset violations end $violation
  }
  return $violations
}

proc routed_drc_report { report when } {
  set violations [routed_drc_violations $report]
  puts "routed drc: [llength $violations] violations $when"
  foreach violation $violations {
    puts [format "routed drc:   %s on %s at (%s) in %s" [dict get $violation type] \
      [dict get $violation layer] [join [dict get $violation box] " "] \
      [join [dict get $violation nets] " "]]
  }
  return $violations
}

# Collect the signal nets with wire within radius microns of a violation
proc routed_drc_nets_near { violations radius } {
  set block [ord::get_db_block]
  set units [$block getDbUnitsPerMicron]
  set boxes {}
  foreach violation $violations {
    if { [dict get $violation box] eq {} } {
      continue
    }
    lassign [dict get $violation box] x1 y1 x2 y2
    lappend boxes [list [expr { round(($x1 - $radius) * $units) }] \
      [expr { round(($y1 - $radius) * $units) }] \
      [expr { round(($x2 + $radius) * $units) }] \
      [expr { round(($y2 + $radius) * $units) }]]
  }
  set nets {}
  set shape [odb::dbShape]
  set shapes [odb::dbWireShapeItr]
  foreach net [$block getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set wire [$net getWire]
    if { $wire eq "NULL" || $wire eq "" } {
      continue
    }
    set bbox [$wire getBBox]
    if { $bbox eq "" || $bbox eq "NULL" } {
      continue
    }
    set near {}
    foreach box $boxes {
      lassign $box x1 y1 x2 y2
      if { [$bbox xMin] <= $x2 && [$bbox xMax] >= $x1
        && [$bbox yMin] <= $y2 && [$bbox yMax] >= $y1 } {
        lappend near $box
      }
    }
    if { $near eq {} } {
      continue
    }

    # Test the wire's own shapes, because a long net's box covers much else
    $shapes begin $wire
    set found 0
    while { !$found && [$shapes next $shape] } {
      foreach box $near {
        lassign $box x1 y1 x2 y2
        if { [$shape xMin] <= $x2 && [$shape xMax] >= $x1
          && [$shape yMin] <= $y2 && [$shape yMax] >= $y1 } {
          set found 1
          break
        }
      }
    }
    if { $found } {
      lappend nets [$net getName]
    }
  }
  return $nets
}

# Take up the wires of the nets and route them again
proc routed_drc_pass { pass violations radius } {
  set block [ord::get_db_block]
  set names {}
  foreach violation $violations {
    lappend names {*}[dict get $violation nets]
  }
  if { $radius > 0 } {
    lappend names {*}[routed_drc_nets_near $violations $radius]
  }
  set names [lsort -unique $names]

  global_route -start_incremental
  set taken {}
  foreach name $names {
    set net [$block findNet $name]
    if { $net eq "NULL" || $net eq "" } {
      continue
    }
    set wire [$net getWire]
    if { $wire ne "NULL" && $wire ne "" } {
      odb::dbWire_destroy $wire
    }

    # Reconnect one pin, so that the global route counts the net as changed
    set iterm [lindex [$net getITerms] 0]
    if { $iterm ne "" } {
      $iterm disconnect
      $iterm connect $net
    }
    lappend taken $name
  }
  global_route -end_incremental \
    -congestion_report_file $::env(REPORTS_DIR)/congestion_routed_drc_$pass.rpt
  if { $radius > 0 } {
    set where "named by the violations or within $radius um of them"
  } else {
    set where "named by the violations"
  }
  puts "routed drc: pass $pass takes up [llength $taken] nets $where:\
    [join $taken { }]"

  detailed_route {*}$::all_args
}

# Try the violating nets alone first, then the nets around each violation too
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_at [lsearch -exact $::all_args -output_drc]
if { $drc_at >= 0 } {
  set drc_report [lindex $::all_args [expr { $drc_at + 1 }]]
}
set violations [routed_drc_report $drc_report "left by the detailed route"]
set pass 0
foreach radius {0 2 5} {
  if { $violations eq {} } {
    break
  }
  incr pass
  routed_drc_pass $pass $violations $radius
  set violations [routed_drc_report $drc_report "after re-route pass $pass"]
}
if { $violations ne {} } {
  puts "routed drc: [llength $violations] violations remain after $pass passes,\
    see $drc_report"
}

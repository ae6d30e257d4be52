# Block synthesis and timing report

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# Expand a file list, following nested -f lists
proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      lappend files {*}[read_file_list [lindex $words $i]]
    } else {
      lappend files $word
    }
  }
  return $files
}

set top [env_or SYN_TOP sol_top]
set out_dir [env_or SYN_OUT build/synth/$top]
set sdc [env_or SYN_SDC syn/sol_top.sdc]
set threads [env_or SYN_THREADS 4]
set memory_bits [env_or SYN_MEMORY_BITS 4096]
set file_lists [env_or SYN_FILE_LISTS rtl/sol.f]
set exclude [env_or SYN_EXCLUDE {}]
file mkdir $out_dir

# Collect sources
set sources {}
foreach list $file_lists {
  foreach source [read_file_list $list] {
    if {[lsearch -exact $exclude $source] < 0} {
      lappend sources $source
    }
  }
}

# Read cell and macro libraries, cells first for the time unit
set_thread_count $threads
foreach lib [env_or SYN_LIBS {}] {
  read_liberty $lib
}
foreach lib [env_or SYN_MACRO_LIBS {}] {
  read_liberty $lib
}
foreach pattern [env_or SYN_DONT_USE {}] {
  set_dont_use -quiet $pattern
}

# Read the design in the selected build
set read_options [list -top $top]
foreach define [env_or SYN_DEFINES {}] {
  lappend read_options -define $define
}
read_rtl {*}$read_options $sources

# Set design rules
set_reset_inputs rst_n
set_design_rules -same_polarity
set_memory_limit $memory_bits
read_sdc $sdc

# Build the netlist
set stages [env_or SYN_STAGES {}]
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}
write_netlist $out_dir/$top.v

# Write reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_wns -as_given > $out_dir/timing.txt
report_tns -as_given >> $out_dir/timing.txt
report_checks -as_given -path_count 50 -format end >> $out_dir/timing.txt
report_checks -as_given -slack_max 0 -path_count 200 -format end > $out_dir/failing.txt
report_checks -as_given -path_count 5 > $out_dir/paths.txt

# List more endpoints on request, whatever their slack
set endpoint_count [env_or SYN_ENDPOINTS 0]
if {$endpoint_count > 0} {
  report_checks -as_given -slack_max 1e9 -path_count $endpoint_count -format end > $out_dir/endpoints.txt
}

# Report the paths into the macro enables and addresses
set macro_pins [get_pins -hierarchical -quiet {*/ce_in */addr_in*}]
if {[llength $macro_pins] > 0} {
  report_checks -as_given -to $macro_pins -path_count 20 -format end > $out_dir/macros.txt
  report_checks -as_given -to $macro_pins -path_count 1 >> $out_dir/macros.txt
} else {
  set channel [open $out_dir/macros.txt w]
  puts $channel "no macro pins"
  close $channel
}

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Summarize cells, area and slack on one line
set results [read_text $out_dir/results.txt]
regexp -line {^cells (\S+)} $results -> cells
regexp -line {^registers (\S+)} $results -> registers
regexp -line {^area (\S+)} $results -> area
set raw_slack none
regexp -line {^worst slack (\S+)} $results -> raw_slack
set estimate_slack none
foreach {match slack} [regexp -all -inline {slack (-?[0-9.]+)} [read_text $out_dir/estimate.txt]] {
  if {$estimate_slack eq "none" || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
set summary [format "%-10s cells %7s registers %6s area %10s um2 slack %9s ps (unrepaired %s ps)" \
  $top $cells $registers $area $estimate_slack $raw_slack]
set channel [open $out_dir/summary.txt w]
puts $channel $summary
close $channel

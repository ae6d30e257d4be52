# Layer cap of rerouted nets

# Give the nets a layer range that laypnr's router keeps to
proc route_mend_cap { nets bottom top } {
  if { [llength $nets] == 0 } {
    return
  }
  set_net_routing -layers $bottom-$top $nets
  puts "route_mend: [llength $nets] nets held to $bottom-$top"
}

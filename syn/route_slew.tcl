# Slew repair after the global route's timing repair

# Buffer for slew and load once more. The flow repairs them before its last
# setup and hold repair, and hold buffers that this repair puts on heavily
# loaded nets (the sector buffer's macro data bits) were left over the limit.
puts "route slew: [sta::max_slew_violation_count] pins over their slew limit before the repair"
repair_design_helper

# Legalize the new buffers and route the nets that moved
global_route -start_incremental
detailed_placement
global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_slew_repair.rpt

# Report what is left on the new routes
estimate_parasitics -global_routing
puts "route slew: [sta::max_slew_violation_count] pins over their slew limit after the repair"

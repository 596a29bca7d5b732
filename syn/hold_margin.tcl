# Hold repair after global routing, with the margin in ns that syn/pnr.mk sets for the
# unit in GRT_HOLD_MARGIN. The macro inputs need 0.8 to 1.0 ns of hold at the slow
# corner, and a routed clock tree can leave them less slack than the estimate from
# global routing. With the margin set for the whole flow, the repair after clock-tree
# synthesis stopped at its limit on hold buffers.
#
# The margin is given as hold uncertainty between registers of the unit's own clock,
# so the paths from the ports, which are timed against the virtual clocks of the
# latency budget, get no delay cells for it. It is taken off again before the design
# is written.
if { ![info exists ::env(GRT_HOLD_MARGIN)] ||
     ![string is double -strict $::env(GRT_HOLD_MARGIN)] } {
  error "hold margin: GRT_HOLD_MARGIN is not a delay in ns"
}
set hold_margin $::env(GRT_HOLD_MARGIN)
log_cmd estimate_parasitics -global_routing
set_clock_uncertainty -hold $hold_margin -from [get_clocks clk] -to [get_clocks clk]
log_cmd repair_timing -hold -max_buffer_percent 40 -match_cell_footprint -verbose
set_clock_uncertainty -hold 0.0 -from [get_clocks clk] -to [get_clocks clk]

# Legalize the new buffers and route their nets
log_cmd global_route -start_incremental
log_cmd detailed_placement
log_cmd global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold_margin.rpt
log_cmd estimate_parasitics -global_routing
report_worst_slack -min -digits 3
write_guides $::env(RESULTS_DIR)/route.guide

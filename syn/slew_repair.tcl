# Last repair of slew and capacitance on the global routes
# The timing repair on the global routes adds buffers after the flow's own design repair and
# leaves the rest of a split net as it is. In the first-path estimator such nets came out of
# detailed routing up to 100 ps over the slew limit. We repair once more, with a margin, route
# the changes incrementally and write the guides again for the detailed router.
estimate_parasitics -global_routing
repair_design -slew_margin 30 -cap_margin 20 -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_slew_repair.rpt
estimate_parasitics -global_routing
report_check_types -max_slew -max_capacitance -violators
write_guides $::env(RESULTS_DIR)/route.guide

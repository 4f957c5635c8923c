# SLACK AT EACH CORNER
# The flow's metrics give the worst slack over all corners, so each corner is
# reported on its own for the layout check.
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format slack_only > $::env(REPORTS_DIR)/6_slack_${corner}_${delay}.rpt
  }
}

# ROUTING
set handle [open $::env(REPORTS_DIR)/6_routed.rpt w]
puts $handle "routed [design_is_routed]"
close $handle

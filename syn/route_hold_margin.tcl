# Hold margin for the repair after global routing

# Replace the flow's margin where config.mk gives the unit its own
if {[info exists ::env(CW_ROUTE_HOLD_MARGIN)] && $::env(CW_ROUTE_HOLD_MARGIN) ne ""} {
  puts "\[pnr\] hold margin after global routing: $::env(CW_ROUTE_HOLD_MARGIN) ps"
  set ::env(HOLD_SLACK_MARGIN) $::env(CW_ROUTE_HOLD_MARGIN)
}

# Routing state and the setup and hold slack at each corner, read by scripts/pnr_check.py.
set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set setup_ws [sta::worst_slack -max -corner $corner]
  set setup_tns [sta::total_negative_slack -max -corner $corner]
  set hold_ws [sta::worst_slack -min -corner $corner]
  set hold_tns [sta::total_negative_slack -min -corner $corner]
  puts $corner_report [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" \
    $corner $setup_ws $setup_tns $hold_ws $hold_tns]
}
puts $corner_report "routed [design_is_routed]"
close $corner_report

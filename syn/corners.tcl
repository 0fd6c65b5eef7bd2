# Routing state, the setup and hold slack at each corner, and the clock insertion delay,
# read by scripts/pnr_check.py.
set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set setup_ws [sta::worst_slack -max -corner $corner]
  set setup_tns [sta::total_negative_slack -max -corner $corner]
  set hold_ws [sta::worst_slack -min -corner $corner]
  set hold_tns [sta::total_negative_slack -min -corner $corner]
  puts $corner_report [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" \
    $corner $setup_ws $setup_tns $hold_ws $hold_tns]
}

# Earliest and latest rising arrival of the core clock at its sinks
sta::redirect_string_begin
report_clock_latency -clocks core_clock -scenes WC
set latency_report [sta::redirect_string_end]
if {[regexp {\n\s*(-?[\d.]+)\s+(-?[\d.]+) latency\n} $latency_report -> earliest latest]} {
  puts $corner_report [format "clock_latency WC earliest %.1f latest %.1f" $earliest $latest]
} elseif {[llength [all_registers -clock_pins]] == 0} {
  puts $corner_report "clock_latency WC none"
} else {
  error "corners.tcl: no latency line in the clock latency report"
}
puts $corner_report "routed [design_is_routed]"
close $corner_report

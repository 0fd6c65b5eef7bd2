# Pre-placement timing of the synthesized netlist at the slow corner.
# Reset pins are left out because the synchronized reset is not yet buffered.
foreach lib [regexp -all -inline {\S+} $::env(STA_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(STA_SDC)
if {$::env(DESIGN_NAME) eq "sav_top"} {
  set_false_path -from [get_cells -hierarchical *u_rst_sync*]
} else {
  set_false_path -from [get_ports rst_ni]
}
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1

# P1 of sav_tage: from the table macros to the direction flop of P2
if {$::env(DESIGN_NAME) eq "sav_tage"} {
  set table_macros [get_cells -hierarchical -filter "ref_name =~ fakeregfile_*"]
  puts "P1 path of sav_tage"
  report_checks -path_delay max -from $table_macros -to [get_pins {u_pred/p2_taken_o$_DFFE_PP_/D}] \
    -format full_clock_expanded -digits 1
}

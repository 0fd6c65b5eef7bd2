# Worst path through each port of each part of a unit, for the budgets between parts.
foreach lib [regexp -all -inline {\S+} $::env(STA_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(STA_SDC)
set_false_path -from [get_ports rst_ni]

foreach port [get_ports *] {
  puts "UNIT_PORT [regsub {\[\d+\]$} [get_full_name $port] ""]"
}

foreach part $::env(PARTS) {
  set names {}
  foreach pin [get_pins $part/*] {
    set name [regsub {\[\d+\]$} [get_full_name $pin] ""]
    if {![regexp {/(clk_i|rst_ni)$} $name]} {
      dict set names $name 1
    }
  }
  foreach name [dict keys $names] {
    puts "PORT $name"
    report_checks -path_delay max -through [get_pins -regexp "${name}(\\\[\\d+\\\])?"] \
      -format full -digits 1
  }
}

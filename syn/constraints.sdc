# 333 MHz core clock; ASAP7 units are picoseconds.
set clock_period 3000
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# PORT GROUPS
# A port that faces the back end, decode, the MMU, ACE or APB names that partner
# (be_, dec_, mmu_, ace_, apb_). Every other port of a unit faces another unit.
set outside_pattern {^((be|dec|mmu|ace|apb)_|[a-z]+_(be|dec|mmu|ace|apb)_).*}
set outside_inputs [get_ports -quiet -regexp $outside_pattern -filter "direction == input"]
set outside_outputs [get_ports -quiet -regexp $outside_pattern -filter "direction == output"]

# OUTSIDE BUDGETS
set_input_delay -max 600 -clock core_clock $outside_inputs
set_input_delay -min 50 -clock core_clock $outside_inputs
set_output_delay -max 600 -clock core_clock $outside_outputs
set_output_delay -min 50 -clock core_clock $outside_outputs

# UNIT BUDGETS
# A signal between two units is valid at the boundary 1.5 ns after the edge, so the
# sender and the receiver each have half of the period. The table below moves the
# boundary of the signals where one side needs more than half:
# - 0.7 ns: signals that the receiver passes on to a third unit in the same cycle, such
#   as the FTQ read ports, which fetch and the prefetch engine turn into advance,
#   translation, cache and probe requests, and the fetch resteer, which selects the FTQ
#   entry sent to the BPU. They leave their sender from flops or a short mux.
# - 1.4 ns: the second crossing of those paths. The cache takes about 1.5 ns from a
#   fetch request to its tag macros and bypass flops.
# - 2.0 ns: the cache response, which a kill from fetch at 1.4 ns can still change.
# - 2.5 ns: event pulses, which sav_top merges with one OR gate into the counter flops
#   of sav_csr, and the probe ready of the cache, which the prefetch engine registers.
#
# For hold, a sender keeps its outputs for 50 ps after the edge (a negative minimum
# output delay), which is the minimum input delay that the receiver assumes. The reset
# of a unit comes from the synchronizer in sav_top and is timed as a signal between
# units.
set unit_boundaries {
  700  {ftq_fetch_.* ftq_pfe_.* ftq_bpu_ready fetch_[a-z]+_resteer.* bpu_pfe_walk_.*
        icache_fetch_req_ready xlate_[a-z]+_req_ready xlate_[a-z]+_resp.* csr_[a-z]+_config}
  1400 {fetch_ftq_advance fetch_xlate_req.* fetch_icache_req.* fetch_icache_kill
        pfe_ftq_.* pfe_xlate_req.* pfe_icache_probe.* ftq_bpu_resteer_entry}
  2000 {icache_fetch_resp.*}
  2500 {[a-z]+_csr_events icache_pfe_probe_ready}
}

proc boundary_time {port_name} {
  set signal [regsub {_[io](\[\d+\])?$} $port_name ""]
  foreach {time patterns} $::unit_boundaries {
    foreach pattern $patterns {
      if {[regexp "^(${pattern})\$" $signal]} {
        return $time
      }
    }
  }
  return [expr {$::clock_period / 2}]
}

foreach port [get_ports -quiet -regexp {.*}] {
  set name [get_full_name $port]
  if {$name eq "clk_i" || [regexp $outside_pattern $name]} { continue }
  set boundary [boundary_time $name]
  if {[get_property $port direction] eq "input"} {
    set_input_delay -max $boundary -clock core_clock $port
    set_input_delay -min 50 -clock core_clock $port
  } else {
    set_output_delay -max [expr {$clock_period - $boundary}] -clock core_clock $port
    set_output_delay -min -50 -clock core_clock $port
  }
}

# The reset pin of sav_top is asynchronous and enters through the synchronizer.
if {$::env(DESIGN_NAME) eq "sav_top"} {
  set_false_path -from [get_ports rst_ni]
}

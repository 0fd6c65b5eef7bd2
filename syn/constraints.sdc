# 333 MHz core clock; ASAP7 units are picoseconds.
set clock_period 3000

# PART CLOCK LATENCY
# In the assembled chip the top-level tree balances the sinks of every laid-out part to one
# arrival, so a crossing's budget runs from that arrival to the next. Each part's ports are
# therefore timed from the arrival of its own clock at its sinks, which is the insertion
# delay of the part's tree. Before clock-tree synthesis the clock carries that figure as
# its ideal latency. Each line gives the insertion delay in ps
# and where it was read: the mean clock arrival at the part's flop and macro clock pins in
# 6_corners.rpt of its routed layout at WC. scripts/pnr_check.py fails a layout whose mean
# is more than 50 ps from its line. Units that are only synthesized take no latency.
set part_latencies {}
proc part_latency {unit latency source} {
  dict set ::part_latencies $unit $latency
}
part_latency sav_top 0 {synthesis only}
part_latency sav_bpu 0 {synthesis only}
part_latency sav_icache 0 {synthesis only}
part_latency sav_csr 128 {make pnr UNIT=sav_csr SIZES=small}
part_latency sav_pfe 130 {make pnr UNIT=sav_pfe SIZES=small}
part_latency sav_ftq 172 {make pnr UNIT=sav_ftq SIZES=small}
part_latency sav_xlate_arb 142 {make pnr UNIT=sav_xlate_arb SIZES=small}
part_latency sav_fetch 200 {make pnr UNIT=sav_fetch SIZES=small}
part_latency sav_btb 420 {estimate; make pnr UNIT=sav_btb SIZES=small read 375}
part_latency sav_bpu_walk 164 {make pnr UNIT=sav_bpu_walk SIZES=small}
part_latency sav_bpu_ras 168 {make pnr UNIT=sav_bpu_ras SIZES=small}
part_latency sav_bpu_pred 150 {make pnr UNIT=sav_bpu_pred SIZES=small, 176 in the gshare build and 113 with TAGE=1}
part_latency sav_bpu_train 133 {make pnr UNIT=sav_bpu_train SIZES=small}
part_latency sav_icache_arrays 600 {estimate}
part_latency sav_icache_fetchq 200 {estimate}
part_latency sav_icache_fill 90 {make pnr UNIT=sav_icache_fill SIZES=small}
part_latency sav_icache_lookup 111 {make pnr UNIT=sav_icache_lookup SIZES=small}
part_latency sav_icache_move 0 {no flops, so no clock tree}
part_latency sav_icache_mshr 180 {estimate; make pnr UNIT=sav_icache_mshr SIZES=small read 165}
part_latency sav_icache_pb 180 {estimate; make pnr UNIT=sav_icache_pb SIZES=small read 164}
part_latency sav_icache_snoop 77 {make pnr UNIT=sav_icache_snoop SIZES=small}
part_latency sav_icache_walk 118 {make pnr UNIT=sav_icache_walk SIZES=small}
part_latency sav_tage 300 {estimate}
if {![dict exists $part_latencies $::env(DESIGN_NAME)]} {
  error "constraints.sdc: no clock latency for $::env(DESIGN_NAME)"
}
set part_latency [dict get $part_latencies $::env(DESIGN_NAME)]

create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_latency $part_latency [get_clocks core_clock]

# A virtual clock holds one latency for both corners, but the part's tree at BC is about
# half as slow as at WC (80 and 35 ps on sav_icache_snoop), so every output would need
# hold padding of half the insertion delay at BC. The ports therefore refer to the clock
# as it reaches one flop of the part, which takes the line above before clock-tree
# synthesis and the propagated arrival of the part's own tree at each corner after it.
# sav_icache_arrays is mostly macros, and nearly every input goes to a macro pin with 50 ps
# of hold, so its reference is the clock pin of a macro. Measured from one of its few flops,
# whose tree arrives about 50 ps earlier, every macro input needed hold padding.
set macro_reference_parts {sav_icache_arrays}
set reference_macro [expr {$::env(DESIGN_NAME) in $macro_reference_parts}]
set reference_pin {}
foreach clock_pin [all_registers -clock_pins] {
  set is_macro [string match fake* [get_property [get_cells -of_objects $clock_pin] ref_name]]
  if {$is_macro == $reference_macro} {
    set reference_pin $clock_pin
    break
  }
}
# A part with no flops (sav_icache_move) has no tree, and its ports keep the ideal clock.
if {$reference_pin eq {}} {
  if {$part_latency != 0} {
    error "constraints.sdc: $::env(DESIGN_NAME) has no flop but a clock latency"
  }
  set port_clock [list -clock core_clock]
} else {
  set port_clock [list -clock core_clock -reference_pin $reference_pin]
}

# PORT GROUPS
# A port that faces the back end, decode, the MMU, ACE or APB names that partner
# (be_, dec_, mmu_, ace_, apb_). Every other port of a unit faces another unit.
set outside_pattern {^((be|dec|mmu|ace|apb)_|[a-z]+_(be|dec|mmu|ace|apb)_).*}
set outside_inputs [get_ports -quiet -regexp $outside_pattern -filter "direction == input"]
set outside_outputs [get_ports -quiet -regexp $outside_pattern -filter "direction == output"]

# CLOCK UNCERTAINTY
# Jitter and the skew left between the parts after the top-level tree balances them, taken
# once on every path, where it ends at a flop or a macro (see the output delays below). Hold
# takes none, because the 50 ps that every crossing holds covers the skew between parts, and
# within a part the propagated clock gives its own skew.
set setup_uncertainty 30
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clock]

# PORT DRIVERS AND LOADS
# Every input is driven by a top-level repeater, and every output drives the stub to the
# first one (about 20 um of wire at the platform's 0.17 fF/um and the repeater's input).
set port_driver BUFx4_ASAP7_75t_R
set port_load 4
set_driving_cell -lib_cell $port_driver -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load $port_load [all_outputs]

# OUTSIDE BUDGETS
# The partner's own constraints hold the wire to it. Inputs may change 50 ps after the
# edge, and outputs must hold as long, as between parts.
set_input_delay -max 600 {*}$port_clock $outside_inputs
set_input_delay -min 50 {*}$port_clock $outside_inputs
set_output_delay -max [expr {600 - $setup_uncertainty}] {*}$port_clock $outside_outputs
set_output_delay -min -50 {*}$port_clock $outside_outputs

# CROSSINGS
# Every unit, and every part of sav_bpu and sav_icache, is laid out on its own. A signal
# between two of them leaves a flop of its sender and is valid 0.6 ns after the balanced
# clock arrival, or enters a flop or a macro pin of its receiver through at most a mux or
# one compare and is needed by 2.4 ns. A macro output with no flop behind it is valid at
# macro_time, its read time after the same arrival. The exceptions below have a line each,
# with the reason, and doc/interface.rst lists them with their budgets. A port that is in
# no line stops the constraints, so a new signal is never timed by default.
# The top-level route between two parts takes route_time out of every crossing: the sender
# must be done half of it before the crossing's time and the receiver starts half of it
# after. 100 ps carries about 250 um of top-level wire with a repeater every 75 um at the
# platform's signal RC. The unit reset has a route of its own (see below). A part with no
# flops (sav_icache_move) takes no share, because it sits between the parts whose flops a
# signal through it leaves and enters, and their shares hold the whole route.
set launch_time 600
set capture_time 2400
set macro_time 1000 ;# 218 ps macro read, then the wire to the edge with no flop behind it
set route_time 100
set crossings {}
proc crossing {time patterns {route {}}} {
  if {$route eq {}} {
    set route $::route_time
  }
  lappend ::crossings $time $route $patterns
}

# BETWEEN UNITS
crossing $launch_time {ftq_bpu_ready ftq_bpu_tail_id ftq_pfe_tail_id ftq_csr_events fetch_[a-z]+_resteer(_valid)? csr_[a-z]+_config
  icache_csr_status bpu_pfe_walk_.* bpu_icache_walk.* icache_bpu_walk.* icache_pfe_demand_miss
  icache_pfe_pb_full icache_pfe_read_id icache_fetch_req_ready icache_fetch_resp.* pfe_icache_probe
  pfe_xlate_req.* pfe_arb_req.* bpu_xlate_req.* bpu_arb_req.* pfe_ftq_xlate
  arb_fetch_req_ready xlate_fetch_req_ready}
# The unit reset leaves a flop of sav_csr by 0.6 ns and reaches the reset pins of every part
# through a top-level buffer tree across the block, which takes 0.6 ns of its own.
crossing 900 {rst_ni csr_top_rst_no} 600
crossing $capture_time {(fetch|bpu|pfe)_csr_events ftq_bpu_commit_entry icache_pfe_probe_ready
  xlate_pfe_demand_valid arb_pfe_demand_valid fetch_icache_req.*}
crossing 700 {ftq_fetch_.* ftq_pfe_.* ftq_icache_fetch_id
  fetch_pfe_progress.* xlate_pfe_demand_vpn arb_pfe_demand_vpn} ;# read muxes and gates behind flops, which the receiver passes on
crossing 850 {pfe_icache_probe_valid} ;# the probe valid, gated by the CSR enable that crosses at 0.6 ns
crossing 950 {xlate_[a-z]+_resp.* arb_[a-z]+_resp_valid arb_client_resp} ;# MMU answers through the arbiter's pending-order read and client compare
crossing 1650 {arb_(bpu|pfe)_req_ready xlate_(bpu|walk|pfe)_req_ready} ;# the arbiter's held and full flops, gated by the request valids of fetch and the walk
crossing 1400 {fetch_xlate_req.* fetch_arb_req.* fetch_icache_kill} ;# answers to the FTQ read ports of the same cycle
crossing 1550 {fetch_ftq_advance} ;# fetch's answer to the FTQ read of the same cycle, into the FTQ's pointer adds
crossing 1600 {pfe_ftq_advance pfe_ftq_rewind pfe_ftq_xlate_valid} ;# the prefetch engine's answers to the FTQ read of the same cycle, into the FTQ's pointer adds
crossing 2600 {icache_csr_events} ;# events of the lookup's second stage, which sav_csr registers
crossing 1500 {ftq_bpu_repair_entry} ;# FTQ read at fetch's resteer, which the BPU turns into a repair write
crossing 2100 {bpu_ftq_push_.*} ;# the FTQ's write, which also moves its tail and ready

# BETWEEN THE PARTS OF SAV_BPU
crossing $launch_time {btb_bpu_init_done btb_bpu_lookup_ready btb_bpu_write_ready
  bpu_top_init_done bpu_btb_fifo_push_(start|entry|target_page) bpu_walk_start_pc bpu_walk_way btb_walk_fifo_ready top
  btb_write btb_write_valid gshare_write gshare_write_row gshare_write_data walk_bpu_.*
  walk_btb_.* walk_icache_req.* walk_xlate_req.* icache_walk_.* commit commit_valid redirect
  redirect_valid tage_bpu_init_done tage_bpu_predict_ready tage_bpu_result_taken}
crossing $capture_time {btb_bpu_events btb_bpu_hit_way btb_bpu_victim_way bpu_btb_lookup_ignore
  bpu_btb_lookup_start bpu_btb_write bpu_btb_write_valid btb_walk_install_ready push_value
  commit_entry bpu_tage_flip bpu_tage_predict_id bpu_tage_push_path bpu_tage_push_taken
  bpu_tage_restore_keep bpu_tage_restore_path bpu_tage_restore_push bpu_tage_restore_taken}
# B1 takes the BTB's answer and B0 issues the next lookup in one cycle, so that a block is
# predicted every cycle. Their handshakes with the walk and the RAS answer in the same cycle.
crossing 900 {bpu_btb_fifo_push_valid} ;# the walk's FIFO valid, which crosses from the walk at 0.6 ns, gated by a flop of B2
crossing 900 {btb_bpu_far_page} ;# a far-table read flop, then its 350 ps read mux
crossing 1400 {btb_bpu_hit} ;# tag compare after the macro read
crossing 1600 {btb_bpu_fifo_hit btb_bpu_entry} ;# FIFO compare and the hit way's entry
crossing 1700 {bpu_btb_lookup_valid bpu_btb_accept} ;# B0's fire and B1's accept, from the FTQ ready and the flush
crossing 1700 {bpu_walk_start bpu_walk_abort bpu_walk_result_accept} ;# walk handshakes of B1 and the flush
crossing 1700 {pop restore} ;# B2's return and the flush repair of the RAS
crossing 1750 {btb_bpu_fall_through} ;# an add on the hit entry
crossing 1800 {push} ;# B2's call, from the BTB answer
crossing 2050 {restore_checkpoint} ;# the FTQ repair entry, passed to the RAS flops through a wide restore mux

# TAGE BUILD CROSSINGS
# sav_bpu_pred and sav_bpu_train drive sav_tage through these ports in the TAGE build, and
# the gshare build ties them off. sav_tage turns each into table rows or history in the
# same cycle.
crossing 1100 {bpu_tage_result_hold} ;# B2's stall from the FTQ ready
crossing 1200 {bpu_tage_restore_id} ;# the flush block ID, then the history refold
crossing 1250 {bpu_tage_predict_valid tage_update_id} ;# B0's fire, and the commit block ID, into the table reads
crossing 1350 {bpu_tage_predict_pc} ;# B2's target, whose far page crosses at 0.9 ns, or the held start
crossing 1250 {bpu_tage_predict_late} ;# B1's live flag, which picks the BTB's fall-through (its own 1.75 ns line) in sav_tage instead
crossing 1270 {bpu_tage_restore_valid} ;# the FTQ tail compare, then the table read gate
crossing 1350 {bpu_tage_result_accept} ;# the FTQ tail compare, then IDs and history
crossing 1450 {tage_update_valid} ;# commit with last set, into the update checks
crossing 1800 {tage_update_taken tage_update_train} ;# branch outcome and type into the update
crossing 1950 {bpu_tage_push_valid} ;# B1's hit type after the FIFO compare, then the fold select into the table rows

# BETWEEN THE PARTS OF SAV_ICACHE
crossing $launch_time {arrays_valid fetchq_lookup_count fetchq_lookup_replay_.*
  fetchq_lookup_tail fill_csr_pass_dirty fill_lookup_force fill_lookup_pick_.* fill_move_index
  fill_move_pb fill_move_slot lookup_fetchq_chunk
  lookup_fill_busy lookup_invalidate lookup_mshr_poison_hit lookup_pb_invalidate
  lookup_snoop_result_valid lookup_walk_result mshr_chunk mshr_demand mshr_error mshr_fresh
  mshr_line mshr_lookup_alloc_index mshr_lookup_alloc_ready mshr_poison mshr_prefetch
  mshr_received mshr_valid mshr_walk pb_line pb_no_room pb_prefetched pb_promote pb_unread
  pb_valid snoop_lookup_invalidate snoop_lookup_line snoop_lookup_valid walk_lookup_blocked
  walk_lookup_issue_valid walk_lookup_line mshr_fill_(valid|line|chunk|received)
  pb_fill_(valid|promote) lookup_fill_alloc_index fill_mshr_free_index fill_pb_remove_slot
  fill_pick_.* fill_mshr_read_index fill_pb_read_slot lookup_probes lookup_probe_block
  lookup_mshr_probe_block lookup_pb_probe_block mshr_block pb_block lookup_read_id
  lookup_(mshr|pb)_read_id}
crossing $capture_time {lookup_data_read lookup_fence
  lookup_fetchq_index lookup_fetchq_line lookup_fetchq_push lookup_fetchq_update
  lookup_fetchq_wake lookup_fill_busy_next lookup_flush lookup_move_keep
  lookup_mshr_alloc_(chunk|demand|fresh|prefetch|valid|walk) lookup_mshr_join_(index|walk)
  lookup_mshr_poison_all lookup_mshr_flush lookup_mshr_renew
  lookup_pb_clear lookup_pb_match_next lookup_pb_renew lookup_pb_unmark
  lookup_renew lookup_snoop_held lookup_tag_read lookup_tag_read_set lookup_touch
  lookup_touch_way lookup_walk_(issue|array|blocked|wake|way|index|have) fill_mshr_free_valid fill_pb_insert
  fill_pb_insert_(keep|data|unread|block) fill_pb_remove install_keep
  install_data install_way install_prefetched move_data lookup_fill_alloc_(valid|chunk)}
crossing $macro_time {arrays_data} ;# the data macro read, which the fetch queue registers
# The second stage of the lookup answers a fetch, a probe or a walk in the cycle of its tag
# compare, with the PB and MSHR hits of the same line, so that a line has one holder and
# its allocation, merge and macro enables are decided together.
crossing 700 {lookup_compare_line lookup_compare_lines lookup_(mshr|pb)_compare_line
  lookup_data_set} ;# the second stage's line, a mux of its flops and the request register
crossing 750 {fetchq_lookup_blocked} ;# an OR of the entry states, into the lookup's arbitration
crossing $launch_time {mshr_array} ;# the OR of an MSHR's demand and walk flags, which needs no more than a flop's share
crossing 1200 {mshr_fill_read_data pb_fill_read_data} ;# line buffer reads at the fill's picked index through the 512-bit read mux, on to the move
crossing 1000 {lookup_fetchq_entry fill_pb_insert_prefetch} ;# the queue's tail passed back, and an MSHR's mark passed by the move
crossing 950 {move_array move_fill_array} ;# the move's destination, from the picked MSHR's flags
crossing 1250 {fill_move_valid move_valid move_line install_line fill_pb_insert_line mshr_lookup_hit mshr_lookup_hit_index
  pb_lookup_hit_slot} ;# the move's line and the PB and MSHR compares of the second stage
crossing 1280 {pb_lookup_hit} ;# the PB compare of the second stage, ORed over the slots
crossing 1200 {lookup_fetchq_replay_issue} ;# the replay grant, from the arbitration
crossing 1350 {install_write} ;# the move into the array, after its destination
crossing 1500 {lookup_mshr_read_index lookup_pb_read_slot} ;# the second stage's hit index, which picks the line buffer read
crossing 1600 {arrays_way_hit} ;# the tag compare after the macro read and the valid select
crossing 1900 {lookup_data_read_ways} ;# the data macro enables, from the way hit
crossing 1750 {fill_(mshr_)?beat_(valid|index|chunk)} ;# R beats, which a join in the second stage serves in their cycle
crossing 1800 {arrays_set_prefetched} ;# the hit way's mark
crossing 1900 {lookup_fetchq_way} ;# the hit way, encoded from the way hit, which the fetch queue registers
crossing 2000 {fill_(mshr_)?beat_(data|error)} ;# R beats, which the lookup passes to a late requester
crossing 2080 {mshr_lookup_read_data pb_lookup_read_data} ;# line buffer reads at the second stage's hit index through the 512-bit read mux, which the lookup passes to a late requester
crossing 2200 {lookup_pb_join} ;# a fetch joining the MSHR of a line that enters the PB, from the way hit and the join compare
crossing 2450 {lookup_walk_(data|error)} ;# line buffer data and R beats passed to the walk, which registers them
crossing 2050 {lookup_pb_promote} ;# the PB hit of a fetch, from the way hit
crossing 2100 {lookup_mshr_join_demand} ;# a fetch joining an MSHR, from the way hit and the join compare
crossing 2550 {lookup_fetchq_data lookup_fetchq_error lookup_fetchq_state lookup_mshr_alloc_line lookup_fill_alloc_line
  lookup_mshr_join_valid} ;# the second stage's outcome, into the receiver's flops
crossing 2550 {lookup_csr_.* snoop_csr_.*} ;# events of the second stage, which sav_csr registers

# The time and route of a port, as a list.
proc crossing_time {port_name} {
  set signal [regsub {_[io](\[\d+\])?$} $port_name ""]
  foreach {time route patterns} $::crossings {
    foreach pattern $patterns {
      if {[regexp "^(${pattern})\$" $signal]} {
        return [list $time $route]
      }
    }
  }
  # sav_tage is a block of its own, and its ports face the front end that uses it.
  if {$::env(DESIGN_NAME) eq "sav_tage"} {
    return [list [expr {$::clock_period / 2}] $::route_time]
  }
  error "constraints.sdc: no crossing time for $signal"
}

# An output is needed at its time less its share of the route. The setup uncertainty that the
# clock puts on an output is given back, because the flop that captures the signal in the
# receiver takes it.
foreach port [get_ports -quiet -regexp {.*}] {
  set name [get_full_name $port]
  if {$name eq "clk_i" || [regexp $outside_pattern $name]} { continue }
  lassign [crossing_time $name] boundary route
  if {$reference_pin eq {}} {
    set route 0
  }
  if {[get_property $port direction] eq "input"} {
    set_input_delay -max [expr {$boundary + $route / 2}] {*}$port_clock $port
    set_input_delay -min 50 {*}$port_clock $port
  } else {
    set_output_delay -max [expr {$clock_period - $boundary + $route / 2 - $setup_uncertainty}] \
      {*}$port_clock $port
    set_output_delay -min -50 {*}$port_clock $port
  }
}

# The reset pin of sav_top is asynchronous and enters through the synchronizer. The reset
# of a unit comes from that synchronizer and is timed as a flop output.
if {$::env(DESIGN_NAME) eq "sav_top"} {
  set_false_path -from [get_ports rst_ni]
}

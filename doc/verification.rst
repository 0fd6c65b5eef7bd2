Verification plan
=================

The IFU is verified by unit testbenches on the hardest units and by one top-level testbench
that runs team-written RISC-V programs. Every simulation starts every flop and RAM from random
values and runs with the bound checker modules of ``rtl/*/`` on, so the handshake, FIFO and
invariant assertions (one holder per line, the snoop bound and spacing, no hit after an
invalidation, MSHR retirement, FTQ pointer order) are checked in every test. Expected values
come from reference models written from the specification: the FTQ, BTB, BPU and fetch
models of the unit testbenches, objdump listings for branches, Spike's commit log for the
program stream, and the line TLM of the interconnect model for the data of every line.

We use two kinds of evidence for each feature and each rule of the specification:

- A test that checks the outcome against a model or fails on a stated count.
- A cover point that shows the case was reached. Cover points are SystemVerilog cover
  properties in the modules of ``dv/coverage/``, bound into the units by
  ``dv/coverage/sav_cov_bind.sv``. They are compiled only into the coverage build, so the
  design files and the checkers stay as they are. A cover point is named here as
  ``<module>.<label>``, for example ``sav_icache_cover.snoop_kill_pb``.

Tests
-----

Each test is a make target of ``make test``. Seeds and plusargs are given in the
``test.mk`` file of its folder.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it checks
   * - ``test-ftq``
     - Every output against a reference model of the queue, cycle by cycle, at depths 8, 16
       and 32, including redirects that keep or drop each position, a resteer and a redirect
       together, and push, commit and redirect together one below full. The model keeps
       each pushed block's BTB-miss flag and predicts the committed-BTB-miss event in the
       cycle after the block's commit update with ``last``. A directed sequence cuts the
       youngest flagged block with a kept resteer and then a kept redirect, and the test
       fails unless flagged and unflagged last updates and flagged updates without ``last``
       all occurred.
   * - ``test-fetch``
     - Every packet against the instruction stream laid down by the testbench, with
       straddles across chunk, line and page boundaries, fall-through splits, page and access
       faults, upper-half faults and resteers that keep or drop. It fails when any of these
       was not seen.
   * - ``test-icache``
     - A scoreboard checks every fetch and walk chunk against the interconnect model, and a
       must-miss check after invalidations, fence.i and errors. Directed cases cover both
       chunks of a cold line back to back (one AR), two fills to one set, writes at every
       point of a fill, every snoop type, fence.i during a fill, kills, errors, walks joined
       between beats, one line asked for by walk, fetch and probe (one AR), a snoop flood,
       probe back-pressure and more probes than the prefetch buffer holds. Random runs use
       beat 0 first, fixed latency, errors, resets in traffic and stress.
   * - ``test-icache-smoke``
     - The same cache at 4 and 24 MSHRs and 4 and 16 PB lines, with a memory whose words name
       their line and version, so a lookup after a CR handshake must see the new version. It
       fails unless fetch joined a walk, a walk joined a fetch, a fetch waited on a poisoned
       MSHR, the tag bypass was used and the fetch queue ran deep.
   * - ``test-icache-review``
     - Directed cases of the third review's faults at 24 and 4 MSHRs. Every MSHR holds a
       prefetch at a redirect: the PB-full flag stays low until PbLines lines of the new path
       have arrived, the PB then holds only unread new-path lines, fetch reads every new line
       without a read and counts each once as a PB hit (also those installed in the array),
       and the old lines are read again. A loop over both chunks of two resident lines reads
       the tags in every cycle, and each exit-path probe is taken by its ninth offered cycle
       while the loop runs.
   * - ``test-icache-left-block``
     - Prefetched lines of blocks that fetch leaves, at 24 MSHRs and FTQ depth 32 and at 4
       MSHRs and FTQ depth 8, with no redirect, resteer or fetch read. Lines whose block fetch
       leaves while their MSHRs are in flight enter the PB unmarked. Lines of a block ahead of
       fetch fill the PB and raise the PB-full flag, which falls two cycles after fetch leaves
       the block and stays low after the block IDs wrap. A probe of a later block marks them
       again without a read, and probes offered as stale bring their lines in unmarked. It
       fails on the RTL from before the block marks, where the flag stays high.
   * - ``test-btb``
     - B1 outputs against a model kept per set and tag, replacement order, index and tag
       folding, the FIFO, a full write queue, installs offered with and without ready, the
       reset sweep, and that no set holds one start in two ways. The model applies each
       write in the cycle after the port, as the BTB registers it.
   * - ``test-bpu``
     - Every push against a reference model of the BTB, gshare and RAS on a program, with
       resteers, redirects and commits, and the rate of one block every 2 cycles on a taken
       loop.
   * - ``test-bpu-walk``
     - Walks against a reference block computed from the memory image: a chain of blocks,
       four branchless lines with a straddle and the sequential entry, a slow second line,
       a jump across a page, a fault after a branchless line, a bus error, a redirect during
       a walk, a reset during a walk, FIFO fills and promotions, and random code.
   * - ``test-bpu-tage``
     - The program runs of ``test-bpu`` in the TAGE build at the small-tage and default-tage
       sizes, with the same three rates. sav_tage learns the taken loop from the commit
       updates. Every conditional hit must take sav_tage's P2 direction, and the history
       checker (see sav_tage) is bound to sav_tage.
   * - ``test-predec``
     - Every line of four compiled programs against objdump.
   * - ``test-pfe``
     - Probes against the lines of the FTQ blocks and of each walk up to its throttle depth,
       with depth changes, the PB-full hold, flushes and translations dropped after a flush.
   * - ``test-pfe-rules``
     - Directed cases of the pointer return (also with a redirect or resteer in the cycle of
       the demand miss, and over a fetch block that fetch has not touched or has partly
       requested), probe back-pressure, withdrawn probes and their counts, and the re-scan of
       a page dropped by the ITLB (also when three pages are dropped before fetch translates
       the first, and when translations answered after a return miss). Two runs drop pages
       that fetch passes without translating, so that both places of the list are held, and
       then drop a later page (once with the list full). Both fail on the RTL from before the
       release rule, with 5 errors. The block marks of probes are checked as fetch leaves a
       block while its probe is offered and while its job is queued, and throttled probes must
       name the FTQ tail.
   * - ``test-csr``
     - Register access, reset values, PSLVERR, every counter against the events driven, a
       clear, a clear with events in the cycle before it, its own cycle and the cycle after
       it, tear-free 64-bit reads, the shared HI shadow, reset in traffic and the first access
       after reset. Counter 16 (committed BTB misses) is in the random event model and the
       clear cases, and 0x181, 0x186, 0x188, 0x18C, 0x1FC and random offsets from 0x188 up must
       give PSLVERR with zero data.
   * - ``test-top-*``
     - The delivered stream against Spike's commit log, branches against objdump, the data of
       every line against the line TLM, and no second AR for a line in flight. At the end of
       each run counter 16 must equal the back end's count of committed blocks whose FTQ
       push carried the BTB-miss flag, recorded per slot by a monitor at the FTQ push port
       (28 of 3,267 blocks in ``test-top-branchy``, with counter 8 at 33, and 28 in its TAGE
       twin). The target, corner and netlist testbenches bind no such monitor and say so in
       an INFO line. In every run the MMU model fails a translation request that was not
       accepted and is not offered again with the same VPN and kind in the next cycle,
       unless a redirect came in the cycle it was offered. The comments
       in ``dv/top/test.mk`` and ``dv/targets/test.mk`` give what each run adds.
   * - ``test-top-xlate-hold``, ``test-top-xlate-hold-small``
     - The program ``branchy`` with a slow MMU, at the default and smallest sizes. Ready is
       low for 2 to 8 cycles at a time, and the model takes the VPN and kind in the first
       cycle of valid and answers them at the handshake, as the specification lets an MMU
       do. With 4 ITLB entries most prefetch translations miss, and an XLATE_MISS answer to
       a request that is demand at its handshake fails the run. Decode back-pressure,
       interleaved beats, snoops and walks on ITLB hits add traffic.
   * - ``test-corner-*``
     - The requirements' corner cases, each with a required count (see below).
   * - ``test-target-*``
     - The requirements' figures, listed in the README.
   * - ``test-target-block-rate``
     - Fall-through blocks at decode. A loop of 80 blocks, each ending in a beq that is never
       taken and closed by a c.j back, runs with 2 to 12 bytes before each beq and again
       with 26 to 30. After four laps the test measures blocks and bytes per cycle at the
       decode port over 4,000 cycles and must reach 97% of the ideal of each loop (see
       Conditions of the target tests). The bytes counter read over APB must agree with the
       bytes that decode took.
   * - ``test-target-prefetch-chain``, ``test-target-prefetch-chain-small``
     - Prefetch keeps following the FTQ while walks list throttled lines that fetch never
       reads, in the default and smallest builds (see Run notes). Both fail on the present
       RTL.
   * - ``test-top-s4-reads``
     - The 256 KiB loop with the LLC at 48 cycles, decode ready and THROTTLE.DEPTH 4. Decode
       stalls for 60 cycles early in the second pass, at a point drawn from the seed, and the
       test runs 20 seeds. ARs are counted per line from 2,500 cycles before the stall to
       1,500 cycles after it. A line read more than once in that window fails the run, and so
       does a walk, because the BTB holds the loop by then. Each line read again is printed
       with the cycles of its ARs and the lookup (fetch, walk or probe) credited with each.
   * - ``test-top-walk-reads-small``
     - The same loop at the smallest sizes, where the BTB cannot hold it, so most blocks are
       found by walks and each walk lists its throttled lines. ARs are counted per line over
       the second pass up to 16 KiB before its end, and a line read more than once fails the
       run.
   * - ``test-*-tage``
     - Each ``test-top-*``, ``test-target-*`` and ``test-corner-*`` test again in the TAGE
       build, at the default or smallest sizes with ``UseTage`` set (and 256 entries per
       tagged table at the smallest), with the same program, plusargs, checks and floors.
       The reference model of sav_tage checks the instance cycle by cycle, its predictions
       and table writes among them, and the history checker (see sav_tage) checks every
       committed block's history.
   * - ``test-top-ftq-full-tage``
     - Review row TR4 at FTQ depth 8. The back end sends commit updates in 300 of 1,000
       cycles, so the FTQ stays full and a commit's freed slot takes the block waiting in B2.
       The test fails below 100 accepts of an ID in the cycle after that ID's training
       update, counted at sav_tage's ports.
   * - ``test-top-flush-b2-tage``, ``test-top-flush-b2-full-tage``
     - Review row TR10 at FTQ depth 8. An interrupt drops the FTQ tail while B2 predicts it,
       1 to 6 cycles after a redirect, or with a full FTQ whose last block was predicted
       correctly. A flush monitor at the sav_tage ports checks the accept and restore of
       each, and the history checker every committed block. Seed 1 reached 53 of 85 and 88 of
       130 such flushes after a push for the block (floors 30 and 20), and 53 full-FTQ
       restores that pushed a bit again.
   * - ``test-top-reset-start-tage``
     - The rewrite program of ``test-top-s1-rewrite`` on a seed whose start values give the
       clock a falling edge at time zero and a low synchronized reset before the reset pin
       falls. Such a reset reaches the flops only at the first clock edge, and the reference
       model of sav_tage must start there. The test fails unless its monitor sampled the
       reset low before that edge.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - feature
     - test
     - cover points
   * - FTQ redirect, keeping or dropping the named block
     - ``test-ftq``, ``test-top-r5``
     - ``sav_ftq_cover.redirect_keep``, ``redirect_drop``, ``redirect_mispredict``,
       ``redirect_exception``, ``redirect_fence_i``
   * - Fetch resteer on a block ending inside an instruction
     - ``test-fetch``, ``test-bpu``, ``test-top-s1-rewrite``
     - ``sav_ftq_cover.resteer_keep``, ``resteer_drop``
   * - Packets of 32 bytes, split at a fall-through successor, with 32-bit instructions
       across chunk, line and page boundaries
     - ``test-fetch`` and every top-level test
     - ``sav_fetch_cover.packet_full``, ``packet_split``, ``packet_split_and_taken``,
       ``straddle_across_chunk``, ``straddle_across_line``, ``straddle_across_page``,
       ``decode_stall``
   * - Fault packets
     - ``test-fetch``, ``test-top-fault``, ``test-top-errors``
     - ``sav_fetch_cover.fault_page``, ``fault_access``, ``fault_upper_half``
   * - Far targets through the far-target table
     - ``test-btb``, ``test-target-cold-btb-far-calls``
     - ``sav_btb_cover.far_target_hit``, ``far_target_written``, ``far_target_written_by_fifo``
   * - RAS with checkpoints, repaired on a redirect or resteer, and a return that also calls
     - ``test-bpu`` (function 1 ends in a coroutine jalr), ``test-top-branchy``
     - ``sav_ras_cover.ras_call``, ``ras_return``, ``ras_return_and_call``, ``ras_restore``,
       ``ras_restore_and_call``, ``ras_restore_and_return``
   * - BTB FIFO hit and promotion
     - ``test-bpu-walk`` (three conditionals in one line), ``test-btb``
     - ``sav_btb_cover.fifo_hit_seen``, ``fifo_promotion_queued``, ``fifo_promotion_written``
   * - BTB training of a block that a kept redirect named, when kept redirects of younger
       blocks follow before its last commit update
     - ``test-corner-redirect-full`` (its third run fails when such a training write never
       reaches the BTB)
     - ``sav_train_cover.corrected_before_latest_redirect``
   * - Probe walk of one to four lines, and each ending
     - ``test-bpu-walk``, ``test-corner-walk-straddle``
     - ``sav_walk_cover.branch_in_line_1`` to ``branch_in_line_4``, ``sequential_entry``,
       ``translation_fault``, ``line_access_error``, ``aborted``, ``next_page_translation``,
       ``straddle_line_request``, ``fifo_branch``
   * - Throttled prefetch during a walk at depths 0, 1 and 8
     - ``test-pfe``, ``test-corner-throttle``
     - ``sav_pfe_cover.walk_depth_0``, ``walk_depth_1``, ``walk_depth_8``,
       ``walk_depth_8_probe``, ``throttled``
   * - Prefetch buffer hit and promotion
     - ``test-icache`` (PB capacity case), ``test-target-coverage``
     - ``sav_icache_cover.pb_hit_promote``
   * - Prefetch probe held off by ready
     - ``test-icache`` (probe back-pressure case, which requires held cycles),
       ``test-icache-gaps`` (full retry case)
     - ``sav_icache_cover.probe_held_off``, ``probe_retry_queued``, ``probe_retry_two``,
       ``retry_full_drains``, ``sav_pfe_cover.probe_back_pressure``
   * - Probe ahead of fetch after 8 lost tag reads
     - ``test-icache-review`` (loop case)
     - ``sav_icache_cover.probe_goes_first``, ``probe_first_behind_snoop``
   * - Prefetched line installed in the array because every PB slot holds an unread line, and
       its first fetch hit counted
     - ``test-icache`` (PB capacity case), ``test-icache-review`` (old path),
       ``test-top-s4-stall``
     - ``sav_icache_cover.pb_all_unread_install``, ``prefetched_line_array_hit``,
       ``pb_full_flag``, ``sav_pfe_cover.pb_full_holds_probes``
   * - Prefetched lines of an older path, evictable after a redirect or resteer and marked again
       by a probe of the new path
     - ``test-icache-review`` (old path)
     - ``sav_icache_cover.old_path_prefetch_to_pb``, ``old_path_line_evictable``,
       ``renew_old_mshr``, ``renew_old_pb_line``, ``resteer_keeps_old_retry``
   * - Prefetched lines of a block that fetch has left, in the PB and in flight, and marked
       again by a probe of a later block
     - ``test-icache-left-block``, ``test-pfe-rules`` (block marks)
     - assertions ``pb_unread_after_block_left``, ``mshr_fresh_after_block_left`` and
       ``retry_fresh_after_block_left``
   * - Unread line read by a fetch request that waited in the request register after the
       fetch pointer had left its block, and a probe offered as fresh while the read pointer
       is held behind the fetch pointer
     - ``test-top-straight``, ``test-top-straight-small``, ``test-top-s4-reads``,
       ``test-pfe-rules`` (block marks)
     - ``sav_icache_cover.late_unread_read``, assertion ``read_pointer_behind_requests``
   * - L1-I demand-miss pulse to the prefetch engine
     - ``test-icache`` (counted pulses in the probe cases), assertion ``demand_miss_pulse``
     - ``sav_icache_cover.demand_miss_pulse``, ``demand_miss_redirect``
   * - Prefetch dropped on an ITLB miss
     - ``test-top-csr-traffic``, ``test-pfe``, ``test-pfe-rules``
     - ``sav_pfe_cover.itlb_miss_drop``, ``miss_answered_by_demand``
   * - Pointer return after a demand miss on a line that prefetch passed
     - ``test-pfe-rules``, ``test-target-coverage``, ``test-top-return-untouched``
     - ``sav_pfe_cover.return_on_demand_miss``, ``demand_miss_not_ahead``,
       ``return_lists_untouched_block``, ``return_lists_rest_of_block``,
       ``return_passes_requested_lines``
   * - Re-scan of a page dropped by the ITLB once a demand request translates it
     - ``test-target-itlb-reach``, ``test-pfe-rules``
     - ``sav_pfe_cover.rescan_after_itlb_drop``
   * - R error responses and PassDirty
     - ``test-icache`` (errors), ``test-top-errors``
     - ``sav_icache_cover.r_error_beat``, ``sav_csr_cover.pass_dirty_status``
   * - CRRESP values (all zero, IsShared)
     - ``test-icache`` (each snoop type against a resident line), ``test-icache-smoke``
     - ``sav_icache_cover.crresp_zero``, ``crresp_is_shared``, ``acsnoop_invalidating``,
       ``acsnoop_reading``, ``acsnoop_other``
   * - Every counter incremented, and the clear
     - ``test-csr``, ``test-target-coverage``, ``test-top-csr-traffic``
     - ``sav_csr_cover.count_*``, ``counters_cleared``
   * - PSLVERR and the PassDirty status bit
     - ``test-csr``, ``test-top-errors``
     - ``sav_csr_cover.apb_error``, ``pass_dirty_status``

Requests that meet
------------------

One row for each row of the specification's table of requests that meet.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - case
     - test
     - cover points
   * - Invalidating snoop and a fill of the same line
     - ``test-icache-smoke`` (a snoop racing a fill, the waiting fetch gets the data once),
       ``test-icache`` (writes at every point of a fill)
     - ``sav_icache_cover.snoop_kill_mshr``, ``snoop_during_fill_beat``, ``poisoned_retire``
   * - Invalidating snoop and a lookup of the same line
     - Assertion ``no_hit_after_invalidation`` in every simulation, and the versioned memory
       of ``test-icache-smoke``
     - ``sav_icache_cover.snoop_kill_array``, ``snoop_kill_pb``
   * - Invalidating snoop and an install of the same line
     - ``test-icache``, ``test-top-stress`` (data checked against the line TLM)
     - ``sav_icache_cover.snoop_kill_moving``, ``snoop_cancels_install``
   * - New request for a line held by a poisoned MSHR
     - ``test-icache-smoke`` (requires a fetch blocked on a poisoned MSHR),
       ``test-icache-poisoned-probe`` (a probe waits in the retry queue), assertion
       ``poisoned_probe_waits``
     - ``sav_icache_cover.join_poisoned_waits``
   * - fence.i and misses in flight
     - ``test-icache`` (fence.i during a fill, then must-miss checks), ``test-top-fence-i``,
       ``test-corner-fence-prefetch``
     - ``sav_icache_cover.fence_misses_in_flight``, ``fence_prefetch_in_flight``
   * - Two lookups of one line
     - ``test-icache`` (walk, fetch and probe of one line give one AR), ``test-top-r3``, and
       the interconnect model fails a second AR for a line in flight in every top-level test
     - ``sav_icache_cover.join_demand``, ``join_walk``, ``walk_miss``
   * - Redirect and FTQ push in one cycle
     - ``test-ftq``
     - ``sav_ftq_cover.redirect_and_push``
   * - Redirect and fetch resteer in one cycle
     - ``test-ftq``
     - ``sav_ftq_cover.redirect_and_resteer``
   * - Redirect and commit update in one cycle
     - ``test-ftq``, ``test-corner-redirect-full``
     - ``sav_ftq_cover.redirect_and_commit``
   * - BTB writes to one set
     - ``test-btb`` (no start in two ways), ``test-corner-redirect-full``
     - ``sav_btb_cover.write_queue_same_set``, ``write_queue_drop``, ``write_forced``
   * - Commit training and prediction of one gshare row
     - ``test-bpu`` and ``test-top-r9`` (one block every 2 cycles on a taken loop while
       commits train)
     - ``sav_gshare_cover.train_and_predict_one_row``
   * - Translation answer after a redirect
     - ``test-top-r4``, ``test-bpu-walk`` (redirect during a walk), ``test-pfe``
     - ``sav_xlate_cover.stale_answer_dropped``, ``answer_during_flush``
   * - Invalidating snoop and an install or promotion in the cycle of the snoop's action
     - ``test-icache``, ``test-top-stress``
     - ``sav_icache_cover.snoop_cancels_install``, ``snoop_cancels_promotion``
   * - fence.i and an install or promotion in one cycle
     - ``test-icache``, ``test-top-fence-i``
     - ``sav_icache_cover.fence_during_move``
   * - Fetch hit on a way or PB slot that an install or promotion wants
     - ``test-icache`` and ``test-icache-smoke`` scoreboards
     - ``sav_icache_cover.install_waits_for_hit``
   * - Merge in the cycle of a line's last beat
     - ``test-icache`` (beat 0 first and fixed latency runs)
     - ``sav_icache_cover.join_on_last_beat``
   * - Snoop between the first R beat and RACK
     - Not stimulated, because the interconnect must not do it. The interconnect model never
       does.
     - none
   * - ReadClean between the AC and CR handshakes of an invalidating snoop
     - ``test-icache`` (writes at every point of a fill), ``test-top-stress``
     - ``sav_icache_cover.snoop_during_fill_beat``

The sections of the specification on translation, the prefetch engine, the probe port and
the registers give further outcomes where two requests meet on one resource. They have
these rows.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - case
     - test
     - cover points
   * - Translation request accepted in the cycle of a redirect or resteer (its answer is
       discarded)
     - ``test-pfe``, ``test-top-r5``
     - ``sav_xlate_cover.request_during_flush``
   * - Pointer return and a redirect or resteer in one cycle (the redirect or resteer wins)
     - ``test-pfe-rules`` (a demand miss while ahead in the cycle of each)
     - ``sav_pfe_cover.return_lost_to_flush``
   * - Pointer return in the cycle in which fetch passes a prefetch pointer level with it
     - ``test-ftq``, the FTQ pointer-order proof (``make formal``) and the rewind assertions
       of the FTQ checker
     - ``sav_ftq_cover.rewind_as_fetch_passes``
   * - Redirect and the probe retry queue (waiting probes dropped and counted, a retry that
       issues goes on)
     - ``test-icache`` (probe back-pressure case), ``test-icache-gaps`` (full retry case, two
       dropped)
     - ``sav_icache_cover.redirect_drops_probes``, ``retry_issue_on_redirect``,
       ``retry_full_redirect``
   * - Three prefetches dropped in one cycle
     - ``test-csr`` (three a cycle, counted against the events driven)
     - ``sav_csr_cover.count_dropped_three``
   * - Counter clear and an event in one cycle (events from the clearing cycle on count)
     - ``test-csr`` (events in the cycle before the clear, in its cycle and after it)
     - ``sav_csr_cover.clear_with_event``, ``clear_with_new_event``
   * - STATUS clear and a new PassDirty error in one cycle (the bit stays set)
     - ``test-csr``
     - ``sav_csr_cover.status_clear_with_error``
   * - LO reads of two counters before a HI read (the shadow is the later one's)
     - ``test-csr``
     - ``sav_csr_cover.shadow_of_other_counter``

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - corner case
     - test and its required count
     - cover points
   * - A snoop to a line in flight, in the prefetch buffer and being delivered, in one cycle
     - ``test-corner-snoop-triple`` requires invalidating snoops to a line with an AR and no
       beat, to a prefetched line not yet used and to the line of the packet offered to
       decode. It also counts cycles in which all three exist, but does not require them.
     - ``sav_icache_cover.snoop_kill_triple``, ``snoop_kill_mshr``, ``snoop_kill_pb``,
       ``snoop_kill_array``, ``snoop_kill_moving``
   * - A 32-bit instruction straddling a line whose second half misses during a walk
     - ``test-corner-walk-straddle`` requires straddles whose second line was read during a
       walk, and ``test-bpu-walk`` checks the entry after four lines ending in a straddle.
     - ``sav_walk_cover.straddle_line_request``, ``sav_icache_cover.walk_miss``
   * - A redirect in the cycle of FTQ full, a prefill write and a commit update to one set
     - ``test-corner-redirect-full`` requires the case 20 times in its first run, with the
       prefill and the trained block on one start in its second, and with a training write
       dropped at a full BTB write queue in its third. Every training write of a released
       commit must land in a way or be counted as dropped.
     - ``sav_top_cover.redirect_full_prefill_commit``, ``sav_ftq_cover.redirect_when_full``
       (the set match is made by the test's monitor)
   * - A fence.i with prefetches outstanding
     - ``test-corner-fence-prefetch`` requires fence.i redirects over unused prefetch ARs.
     - ``sav_icache_cover.fence_prefetch_in_flight``

Design review rows
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - row
     - test
     - cover points
   * - R1
     - ``test-icache``, ``test-icache-smoke``, ``test-corner-merge-beats``
     - ``sav_icache_cover.join_prefetch_between_beats``, ``join_walk_between_beats``
   * - R2
     - ``test-icache`` (beat 0 first), ``test-top-straight``, ``test-top-straight-small``
     - ``sav_icache_cover.all_mshrs_busy``
   * - R3
     - ``test-top-r3``, ``test-icache`` (both chunks of a cold line)
     - ``sav_icache_cover.join_demand``
   * - R4
     - ``test-top-r4``
     - ``sav_xlate_cover.stale_answer_dropped``
   * - R5
     - ``test-ftq``, ``test-top-r5``
     - ``sav_ftq_cover.redirect_keep``, ``redirect_drop``, ``redirect_exception``
   * - R6
     - ``test-top-reset``, ``test-csr`` (first access after reset)
     - ``sav_top_cover.boot_redirect_first_cycle``
   * - R7
     - ``test-target-sequential``, ``test-icache-smoke``
     - ``sav_csr_cover.count_mshr_merge``, ``count_pb_hit``
   * - R8
     - Snoop bound and spacing assertions, ``test-icache`` (snoop flood, probe back-pressure),
       ``test-top-r8-flood`` (a snoop offered in every cycle, accepted in every fourth)
     - ``sav_icache_cover.ac_held_off``, ``probe_held_off``
   * - R9
     - ``test-bpu``, ``test-top-r9``
     - ``sav_gshare_cover.train_and_predict_one_row``
   * - R10
     - ``test-target-cold-btb``, ``test-target-cold-btb-far-calls``
     - ``sav_btb_cover.fifo_hit_seen``
   * - S1
     - ``test-fetch``, ``test-top-fence-i``, ``test-top-s1-rewrite``
     - ``sav_ftq_cover.resteer_keep``, ``resteer_drop``
   * - S2
     - ``test-bpu-walk`` (fault after a branchless line ending in a straddle)
     - ``sav_walk_cover.translation_fault``, ``straddle_line_request``
   * - S3
     - ``test-icache-smoke``, assertion ``no_hit_after_invalidation``
     - ``sav_icache_cover.snoop_kill_array``
   * - S4
     - ``test-top-s4-stall``, ``test-icache`` (PB capacity case)
     - ``sav_icache_cover.pb_all_unread_install``, ``pb_full_flag``
   * - S5
     - ``test-target-coverage``
     - ``sav_csr_cover.count_pb_hit``, ``count_mshr_merge``
   * - T1
     - No test checks the discarded answer directly. ``test-target-calls-itlb32`` (the call
       web with 32 translations) reaches the case 8 times in the coverage build, and a used
       answer would fetch the wrong line, which the testbench compares against Spike's
       commit log. ``test-target-coverage``, with 128 translations, no longer reaches it.
     - ``sav_top_cover.prefetch_answer_after_resteer``
   * - T2
     - ``test-icache-smoke`` memo cases
     - ``sav_icache_cover.memo_cleared_by_install``
   * - T3
     - ``test-icache-review`` (old path), assertion ``pb_full_after_path_change``
     - ``sav_icache_cover.old_path_prefetch_to_pb``, ``old_path_line_evictable``
   * - T4
     - ``test-ftq``, the FTQ pointer-order proof (``make formal``) and the rewind assertions
       of the FTQ checker
     - ``sav_ftq_cover.rewind_as_fetch_passes``
   * - T5
     - ``test-icache`` (PB capacity case) and ``test-icache-review`` (old path) count every
       prefetched line once, also those installed in the array
     - ``sav_icache_cover.pb_all_unread_install``, ``prefetched_line_array_hit``
   * - T6
     - ``test-icache-review`` (loop case), assertion ``probe_losses_bound``
     - ``sav_icache_cover.probe_goes_first``, ``probe_held_sixteen_cycles``
   * - T7
     - ``test-pfe-rules`` answers a translation miss in the cycle in which the enable goes
       low and withdraws a held probe, and checks that the cycle counts 2.
     - ``sav_pfe_cover.drop_and_withdraw``
   * - T8
     - ``test-pfe-rules`` returns over a fetch block that fetch has not touched, whose first
       line it has requested and whose lines it has all requested, and checks the lines
       probed. ``test-top-return-untouched`` requires lines of untouched fetch blocks to be
       probed after returns in a program run.
     - ``sav_pfe_cover.return_lists_untouched_block``, ``return_lists_rest_of_block``,
       ``return_passes_requested_lines``

Coverage
--------

``make coverage`` runs the gating tests of ``make test`` with the same seeds and plusargs,
built with ``COVERAGE=1`` into ``build/cov/sim/``. That switch adds Verilator's
``--coverage-line --coverage-user`` and the cover modules to every simulator build, and
each run writes its own data file into ``build/cov/data/``. The files are merged with
``verilator_coverage`` into ``build/cov/merged.dat``, and annotated sources are written to
``build/cov/annotated/``. ``dv/coverage/coverage_check.py`` then reads the merged file.

- Line and branch figures count the files of ``rtl/`` only, without the checker and bind
  modules. A point is covered when it ran in any instance of any build.
- Verilator gives a line point to each statement block of a procedural block and a branch
  point to each arm of ``if``, ``case`` and the conditional operator. A continuous
  assignment without a conditional operator has no point.
- A source line counts as covered when every block that holds it ran.
- Counts include the cycles before the reset has reached every flop, in which the design
  runs from random initial state. With ``SAV_COV_FROM_RESET=1`` in the environment, each
  simulation clears its counts on the third clock edge with reset held. Verilator counts a
  branch-free ``always_comb`` block or function only when the model first settles, so in
  that mode such code is reported as not run and the line figure is too low. The branch figure of that
  mode shows which arms were reached only from random initial state. In the last run of
  ``SAV_COV_FROM_RESET=1 make coverage`` the branch figure was unchanged, and the line
  points it reported as not run were branch-free ``always_comb`` blocks and functions and
  the default arm of the probe walk's next-state decode.
- Each exclusion in ``dv/coverage/exclusions.tsv`` names a file, a line or range and its
  reason. An exclusion that matches no point fails the check, so the list cannot go stale.
- The floors are 90% of lines and 90% of branches, and every cover point must be hit. They
  hold over all of ``rtl/``, and over the files of sav_tage (``rtl/tage/``) and the rest of
  ``rtl/`` each on its own, so that neither block can lean on the other's figure.
- Each simulation names its data file after its test (``SAV_COV_TEST``, set by the make
  target). Every data file is read line by line besides being merged, because
  ``verilator_coverage`` skips lines it cannot read.
- The target fails on a failing test, a gating test with no data file, an unparsed line or
  an empty data file, an exclusion without a file, a line range or a reason, a line or
  branch figure below its floor, no RTL points, and a cover point declared in
  ``dv/coverage/`` that is missing from the data or was not hit.

Covergroups are not used for the figures because ``get_coverage()`` returns 0 in Verilator
and ``binsof`` is ignored. The check reads the counts from the data file.

CI runs the target after ``make elab``, and its figures are in the README. The branch arms that the last
run of ``make coverage`` left uncovered are:

- ``sav_btb_wq``: a push that merges into a queued write of the same start and carries an
  install or a FIFO promotion (two arms).
- ``sav_icache_walk``: the walk port waiting in its lookup state for a result that is not
  there in the first cycle.
- ``sav_bpu_walk``: the probe walk waiting in its parse state for the predecoded line.

Review gaps
-----------

The gaps that the third review of the prefetch rules listed (rows G1 to G6 of the design
review) are checked by these tests:

- G1, retry queue scope: ``test-icache-gaps``, retry scope and full retry cases.
- G2, probes of poisoned and errored MSHRs: ``test-icache-gaps``, errored MSHR case, and
  ``test-icache-poisoned-probe``, which also covers row G7.
- G3, units of the dropped-prefetch counter: ``test-pfe-rules``, back-pressure, re-scan and
  requests that meet, and ``test-icache-gaps``, retry scope case.
- G4, pointer returns that meet a redirect, a resteer or each other: ``test-pfe-rules``,
  requests that meet, and ``test-ftq``.
- G5, a probe handshake in the redirect cycle: ``test-pfe-rules``, requests that meet, and
  ``test-icache-gaps``, redirect probe case.
- G6, MSHR turnaround: ``test-icache-gaps``, turnaround case, and ``test-target-sequential``.

sav_tage
--------

The predictor has its own testbench, ``dv/tage/tb_tage.sv``, with a reference model in C++
(``dv/tage/tage_model.cpp``) written from ``doc/tage.rst``. The model forms its folds from
the history register directly rather than incrementally. The testbench mirrors every table
from the writes at the RAM wrappers named in the specification, checks every P2 result
against the model's prediction from those rows, and checks every table write (which tables,
row and data) against the model's own update of the rows, in the order of the update
pipeline. It tells an update's read from an aging sweep's by the base table read.
Init-done timing, ready (low in exactly the stolen cycles), the allocation pulses and the
error bits are checked cycle by cycle, and the model fails on any overflow of the update
queue and on any table write while reset is held. The bound checker
``rtl/tage/sav_tage_checker.sv`` runs in every simulation.

In the TAGE build of ``sav_top`` the bound module ``dv/top/sav_tb_tage_history.sv`` checks
that each committed block was predicted with the history of the committed conditionals
before it (review row TR1). It rebuilds the global history from sav_tage's push, flip,
restore, accept and update ports by the rules of the specification, and keeps the first
300 bits seen by each accepted prediction. At a block's last commit update these bits are
compared with a shadow of committed outcomes. A block adds to the shadow the outcome of its
last committed conditional when the push counts of its own and the next block's
predictions differ by one, and nothing when they are equal. We settle a block's bit at the
next block's last commit update, because only then are both counts final. The other
conditionals of a block are not-taken ones that no prediction saw, and they are counted as
hidden. A block with a bit but no conditional at its end, a block without a bit whose
conditional was taken or was predicted at the end of its FTQ entry, and any differing bit
fail the run, except one case that the design cannot see: a BTB entry that another start
aliases shows a conditional that the block does not hold, and its not-taken bit stays in the
history because the fall-through is the correct path. Such a bit is kept on both sides and
counted. The checker prints the blocks compared, the bits, the hidden conditionals and the
aliased ones, and fails when no block was compared. ``dv/top/sav_tb_tage_history_bind.sv``
binds it into every sav_tage instance inside ``sav_bpu``, in the top-level TAGE builds and
in ``test-bpu-tage``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it checks
   * - ``test-tage-random``
     - Random predictions, holds, accepts, pushes, flips, restores and updates at 32 IDs and
       1,024 entries, 16 and 512, and 8 and 256, with an aging period of 1,024 updates so the
       aging sweep runs. A quarter of the updates only retire their ID (train low, random
       direction). Seed 3 of the two outer builds resets twice in traffic. Seed 4
       (``+bursts=1``) alternates filling the IDs with no update and updating in every
       cycle, and must reach a full queue and an update entering it.
   * - ``test-tage-wrong-path``
     - Bursts of random predictions and pushes after a conditional, up to the deepest
       restore (S pushes back), then a restore with the resolved direction. The correct-path
       predictions must equal those of a run of the same trace with no wrong paths.
   * - ``test-tage-directed``
     - One case for each review row TR1 to TR4, the flip, each row of the specification's
       table of requests that meet, allocation with no candidate, a predict in the first
       cycle after init-done, and each protocol error with its sticky bit. Case ``tr2`` (32
       and 8 IDs) predicts in every cycle, prints its predict rate and stolen cycles, and
       requires full-queue steals with every queued update reading its rows exactly once.
   * - ``test-tage-trace``
     - Branch traces of the programs ``branchy``, ``tight_loop``, ``fence_i`` and
       ``tage_kernels`` (from Spike's commit log) and of four synthetic kinds (loops of fixed
       trip count, a branch that repeats one 100 to 250 conditionals back, biased and random
       branches), driven as a front end would, with restores on mispredictions. It prints
       mispredictions per 1,000 branches and per 1,000 instructions for sav_tage and for a
       model of the project's gshare, and fails unless sav_tage is lower on the loop and
       correlated traces.
   * - ``test-tage-short-loop``
     - A loop of trip count 5 between random branches, with updates 6 and 40 cycles after
       each prediction. The loop part must predict at least 40% of the branches at both
       latencies (review row TR7).

The meeting rules map onto the directed cases as follows: predict and push
(``meet_predict_push``), restore against predict, push and flip (``meet_restore_wins``),
restore and accept (``meet_restore_accept``), restore of the ID in its update cycle
(``meet_restore_update``), an update's read and a predict (``meet_x0_predict``), a write and
a read of one row (``meet_write_read``), two updates on one row (``meet_two_updates``), an
update and the aging sweep on one row (``meet_update_aging``), accepts in U0 and U1
(``meet_accept_u0``, ``tr4``) and P1 into a held P2 (``meet_p1_held``, ``tr3``).

The cover points of ``dv/coverage/sav_tage_cover.sv`` show each provider (base and T1 to
T8), the alternate used, allocation found and not found, the aging sweep's start and rows
(also ahead of a waiting update), SC and loop overrides, restore depths 0, 1 and S, a
predict with push and flip, forwarding of base, tagged and SC rows in X1, and retire-only,
skipped and cycle-stealing updates and an update into a full queue. ``make formal`` proves
the fold invariant and restore exactness of ``sav_tage_hist`` and the loop counts across
restores of ``sav_tage_loop`` (see ``formal/README.md``). The checker asserts the loop
property in every simulation (``assert_loop_restore_exact``), and that at most one way of
a loop set hits.

We checked the testbench by breaking the model in eleven ways, one at a time. Ten were
caught. A theta reset of 21 instead of 20 was not. SC sums are odd, so thresholds of 20 and
21 pass the same sums, and only the doubled threshold of a confident TAGE tells them apart
(a sum of 41).

Run notes
---------

This section gives the conditions behind the figures in the README and the figures that
only the tests print.

Builds and run times
^^^^^^^^^^^^^^^^^^^^

``make lint`` and ``make elab`` check four builds of Savona-IFU and two of sav_tage:

- the default build and the smallest build (BTB 1,024, FTQ 8, MSHRs 4, PB 4),
- each of them as a TAGE build, the smallest with 256 entries per tagged table,
- sav_tage at 32 IDs with 1,024 entries per tagged table and at 8 IDs with 256.

The last CI run on 8 cores shared the machine with a second copy of itself, a layout, a
synthesis and a gate-level build. In it ``make test`` took about 13 minutes, ``make
coverage`` 31 minutes (``JOBS=2 -j8``), ``make mutants`` with its eqy proofs about 45 minutes and
``make formal`` about 4 minutes with three tasks at a time.

Figures of the specification
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These figures check limits that the specification sets, not targets of the requirements.

.. list-table::
   :header-rows: 1
   :widths: 35 20 30 15

   * - figure
     - limit
     - measured
     - make target
   * - snoop acceptance with ACVALID and CRREADY high in every cycle
     - one AC handshake every 4 cycles
     - 5,000 AC handshakes in the 20,000-cycle window, none missed
     - ``test-top-r8-flood``
   * - probe wait behind a loop that reads the tags in every cycle
     - 9 offered cycles
     - 9 cycles at most, at 24 and at 4 MSHRs
     - ``test-icache-review``
   * - reset release to ACREADY and PREADY high
     -
     - after edge E3
     - ``test-top-reset``
   * - reset release to init-done
     -
     - after edge E1027 (E515 at 1,024 BTB entries)
     - ``test-top-reset``
   * - accepts of an ID in the cycle after its update (review row TR4)
     - at least 100 (test floor)
     - 1,684, of which 817 after a training update
     - ``test-top-ftq-full-tage``

Conditions of the target tests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- The sequential and coverage figures use an MMU model whose TLB holds 128 translations.
  With 32 translations the 64 pages of the loop do not stay translated, prefetch
  translations miss, and the prefetch engine re-scans each page once fetch has translated
  it. Sequential delivery is then 18.2 B/cycle, which ``test-target-sequential`` prints as
  INFO. Fetch still waits for each page's translation and misses on about four lines at the
  start of the page before the prefetches catch up.
- ``test-target-calls-itlb32`` runs the call web of the coverage target with prefetch on and
  32 translations, so prefetch translations wait for walks and some are answered after a
  resteer of fetch (review row T1). It gates on the stream check against Spike and the
  counter checks, and its figures are not targets.
- ``test-target-itlb-reach`` runs the sequential loop with 32 translations (18.18 B/cycle,
  printed but not gated). It checks that once a demand request has translated a page, the
  rest of its lines come from prefetch. A line visit is a fetch chunk request for a line not
  requested in the previous 1,024 cycles. It counts as a demand miss when the line's first
  AR at or after that request comes two or more cycles later. Visits within 108 cycles of a
  demand translation of their page answered XLATE_OK are not judged. That grace is the
  longest walk of the MMU model (60 cycles) plus one LLC round trip (48 cycles). The last
  run judged 5,379 visits, 2,339 of them in the grace, and found no demand miss outside it.
  The coverage build, whose testbench draws other random values from the same seed, judged
  5,394 visits (2,341 in the grace) and found none either.
- The cold-BTB figure counts a first-seen taken direct branch when a correct entry (start,
  offset, type and target as objdump gives them) was in the BTB or FIFO before the fetch
  request that delivered it. Counting from the first request of the chunk instead, which is
  often a wrong-path fetch after a cold conditional, gives 56.9% (55.1% with far calls). The
  target prints both, and beside them the fetch cycles lost behind walks (48,320 of 66,449).
- The block-rate target computes its ideal from one lap of Spike's commit log. The BPU
  predicts one block per cycle and loses one cycle after each predicted-taken branch. A
  packet holds whole instructions, at most 32 bytes and at most two blocks (the end of one
  and the start of its fall-through successor), and nothing after a taken branch. The ideal
  cycles per lap are the larger of the BPU cycles and the fewest packets. For the loop of
  short blocks this gives 81 blocks in 82 cycles (0.988 blocks and 10.66 bytes per cycle),
  and for the loop of 30-to-34-byte blocks 81 blocks and 2,562 bytes in 83 packets (0.976
  blocks and 30.87 bytes per cycle). The window opens after four laps, so every line is in
  the L1-I and the BTB and direction predictor are trained, and the run prints the BTB
  misses and redirects of the window beside the rates.
- The coverage figure is measured per access. An access is a run of correct-path
  instructions in one line, named by the stream index of its first instruction, so the runs
  with prefetch off and on name the same accesses. A monitor at the ports of
  ``sav_icache_lookup`` charges each counted event (demand miss, PB hit, merge into a
  prefetch MSHR) to the line of the fetch result written in the same cycle, and an access
  takes the latest event on its line between the end of the line's previous access and its
  own end. Both runs fail on an event with no fetch result. The figure is the share of the
  accesses of the second pass that are demand misses with prefetch off and PB hits or merges
  with prefetch on. The counter ratio (PB hits plus merges with prefetch on over demand
  misses with prefetch off) is printed beside it. The target runs only in the default
  sizes. The same two runs in the smallest build, made once outside ``make test``, give
  72.4% of 823 accesses and a counter ratio of 446.5%.

  .. list-table::
     :header-rows: 1
     :widths: 40 30 30

     * - figure
       - gshare build
       - TAGE build
     * - demand-miss accesses with prefetch off
       - 3,840
       - 3,941
     * - of those, PB hits / merges with prefetch on
       - 2,063 / 1,231
       - 2,356 / 1,056
     * - coverage share
       - 85.8%
       - 86.6%
     * - counter ratio
       - 96.0%
       - 95.3%

- ``test-target-prefetch-chain`` runs a chain of 150 blocks 1 KiB apart, each 2 to 6
  instructions and a jump to the next, the last one back to the first. The last block counts
  laps with a store that reaches tohost only at the end, so the program has no conditional
  branch. The lines fall into 16 sets of the L1-I, so every lap misses on every block. The
  BTB starts cold, THROTTLE.DEPTH keeps its reset value of 4, the LLC answers in 48 cycles and
  decode is always ready. Counters 5 (prefetches issued) and 2 (demand misses) are read over
  APB every 1,000 cycles from 2,000 to 26,000 cycles after the reset release, in one run with
  prefetch on and one with it off. The first lap runs on walks until about cycle 11,000. The
  test requires prefetches in every window, and demand misses with prefetch on at most 30% of
  those with prefetch off, which is the complement of the 70% coverage target.
  ``test-target-prefetch-chain-small`` runs the same at the smallest sizes. The TAGE twins
  give 24 of 24 windows with 8 / 2,137 misses and 9 of 24 with 1,118 / 1,124.

  .. list-table::
     :header-rows: 1
     :widths: 34 22 22 22

     * - build
       - windows with prefetches
       - demand misses on / off
       - verdict
     * - default
       - 24 of 24
       - 8 / 2,137
       - passes
     * - smallest
       - 10 of 24
       - 1,093 / 1,112
       - fails

Redirect with the FTQ full
^^^^^^^^^^^^^^^^^^^^^^^^^^

``test-corner-redirect-full`` builds the requirements' case of a redirect in the cycle of FTQ
full, a prefill write and a commit update to one BTB set. The back-end model holds its commit
updates and a legal redirect, and releases both in the cycle in which a bound monitor sees a
prefill taken with the FTQ full on the set of the held update. Each training write of a
released commit must land in a way or be counted as dropped, and each of the three runs
fails when its own case is not reached. In the last runs:

- The first run reached the case in 137 cycles, with 136 releases and 57 holds that ran out,
  and all 137 training writes landed.
- The second holds redirects until five blocks are open. The prefill and the trained block
  shared a start in its one case, and its training write landed.
- The third fills the FTQ with correct blocks and then releases the held updates in a burst,
  each with a redirect, so training writes meet a full BTB write queue. 174 training writes
  landed and 3 were dropped and counted. This run needs the training of blocks whose kept
  redirect was followed by kept redirects of younger blocks.

Narrow cases and seeds
^^^^^^^^^^^^^^^^^^^^^^

- ``test-top-s4-stall`` measures recovery against the delivery rate of the 1,000 cycles
  before the stall, with no floor on that rate. A 64-cycle window that starts within 100
  cycles of the end of the stall and reaches 90% of that rate counts as recovered.
- The dropped-prefetch counter counts requests and the issued counter counts lines, as the
  specification defines them, so the two do not add up to lines.
- ``test-corner-merge-beats`` reaches its case in a narrow window, one to six merges between
  beats per run. Seeds 2, 4 and 8 of seeds 1 to 12 reach none, and wider beat gaps change
  none of them, so the test runs on seed 1 (five merges).
- The second run of ``test-corner-redirect-full-tage`` (prefill and trained block on one
  start) runs on seed 22, not 21. On seed 21 the coverage build of the TAGE simulator, whose
  random start values differ, never has a prefill taken with the FTQ full in a redirect
  cycle, while the plain build reaches the case 18 times. Seeds 22 to 24 reach 18 in both.
- ``test-top-return-untouched`` requires 2 probed lines of untouched fetch blocks after
  returns, and runs on seed 4. With eight fetch block slots fetch reaches a returned block
  sooner, and seed 1 probes only 1 such line, while seeds 2 to 5 probe 7, 4, 9 and 9. The
  TAGE twin probes 4 on seed 4.
- ``test-predec`` checks the start of a compressed instruction that is not a branch only
  through the later branches, 32-bit instructions and carry-out that depend on it, because
  the predecoder no longer reports instruction starts.
- ``test-top-reset-start-tage`` runs on seed 14, whose start values give a synchronized reset
  that is low before the reset pin falls. The gshare build has no such test. Seeds 1 to 60 of
  the gshare target simulator with random start values were run once outside ``make test``
  and pass.
- The call web of ``test-target-coverage-tage`` and ``test-target-calls-itlb32-tage`` holds
  one aliased BTB hit whose conditional the history checker keeps on both sides (block start
  0x8000a042, an entry with a conditional at parcel 36 although no entry was written for that
  start).

Gate-level runs
^^^^^^^^^^^^^^^

Both runs use the netlist of ``make synth UNIT=sav_top SIZES=small`` of the present RTL.

- ``make gate-test`` runs the program of ``test-top-branchy-small`` in the top-level
  testbench under Verilator, with the ASAP7 combinational cell models of the flow and plain
  models of the two flop types of the netlist in ``dv/gate/sav_gate_cells.sv``, because
  Verilator evaluates the flop primitives of the PDK with races. The bound checkers cannot
  bind into a netlist and are left out. Its last build took 15 minutes.
- ``make gate-x`` runs the same netlist in Icarus Verilog with every flop and RAM at X. The
  testbench of ``dv/gate/`` releases reset, sends the boot redirect, answers reads, two snoops
  and two APB reads, and fails on the first control output that is X or Z.

Mispredictions per 1,000 instructions
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every top-level run prints its mispredictions per 1,000 committed instructions
(``INFO MPKI``). The count takes every mispredict redirect of the back end, so it holds
target mispredictions and blocks that the BTB did not know as well as wrong directions. The
programs are short, and the cold BTB weighs on every figure.

.. list-table::
   :header-rows: 1
   :widths: 30 20 14 18 18

   * - test
     - program
     - sizes
     - gshare build
     - TAGE build
   * - ``test-top-branchy``
     - branchy
     - default
     - 74.27
     - 45.02
   * - ``test-top-branchy-small``
     - branchy
     - smallest
     - 74.62
     - 45.98
   * - ``test-top-straight``
     - straight
     - default
     - 0.07
     - 0.07
   * - ``test-top-straight-small``
     - straight
     - smallest
     - 0.07
     - 0.07
   * - ``test-top-stress``
     - branchy
     - smallest
     - 74.62
     - 44.58
   * - ``test-top-fence-i``
     - fence_i
     - default
     - 74.55
     - 58.35
   * - ``test-top-reset``
     - branchy, two resets
     - default
     - 77.42
     - 47.66
   * - ``test-top-fault``
     - straight
     - smallest
     - 0.07
     - 0.07
   * - ``test-top-r3``
     - straight
     - default
     - 0.07
     - 0.07
   * - ``test-top-r4``
     - branchy
     - smallest
     - 74.62
     - 45.98
   * - ``test-top-r5``
     - branchy
     - default
     - 75.67
     - 45.28
   * - ``test-top-r9``
     - tight_loop
     - default
     - 2.83
     - 0.67
   * - ``test-top-errors``
     - branchy
     - smallest
     - 74.62
     - 45.98
   * - ``test-top-return-untouched``
     - branchy
     - default
     - 74.09
     - 44.93
   * - ``test-top-ftq-full-tage``
     - branchy
     - smallest
     -
     - 46.42
   * - ``test-top-flush-b2-tage``
     - branchy
     - smallest
     -
     - 45.98
   * - ``test-top-flush-b2-full-tage``
     - branchy
     - smallest
     -
     - 48.52

sav_tage traces
^^^^^^^^^^^^^^^

``make test-tage-trace`` runs at 32 IDs and 1,024 entries per tagged table. The gshare
figures are of a model of the 16K-entry gshare table of the project, driven by the same
trace. The test fails unless sav_tage is lower than gshare on the loop and long-correlation
traces. On random branches neither can predict, and sav_tage is 3% worse.

.. list-table::
   :header-rows: 1
   :widths: 34 12 16 16 22

   * - trace
     - branches
     - sav_tage, per 1,000 branches
     - gshare, per 1,000 branches
     - MPKI, sav_tage / gshare
   * - program ``branchy`` (Spike commit log)
     - 1,839
     - 176.2
     - 422.5
     - 28.38 / 68.05
   * - program ``tight_loop``
     - 3,000
     - 2.3
     - 5.3
     - 1.17 / 2.66
   * - program ``fence_i``
     - 76
     - 289.5
     - 421.1
     - 35.66 / 51.86
   * - program ``tage_kernels``
     - 24,008
     - 41.3
     - 67.6
     - 13.80 / 22.60
   * - loops of fixed trip count
     - 20,500
     - 1.6
     - 4.2
     -
   * - a branch repeating one 100 to 250 conditionals back
     - 25,600
     - 13.2
     - 28.0
     -
   * - biased branches
     - 8,000
     - 133.8
     - 551.2
     -
   * - random branches
     - 5,000
     - 509.8
     - 494.8
     -

Updates and short loops of sav_tage
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

No training update is dropped. Case ``tr2`` of ``test-tage-directed`` predicts in every
cycle and still trains every update: at 32 IDs 3,458 updates were queued and all read their
rows, in 3,498 stolen cycles (3,455 with the queue full), for a predict rate of 0.650. At 8
IDs the rate is 0.648. In the TAGE build of Savona-IFU, ``test-top-branchy-tage`` queued
1,272 of its 1,839 training updates (the rest finish without a table read) and all read their
rows, in 1,050 stolen cycles.

``test-tage-short-loop`` runs a loop of trip count 5 between random branches. The loop part
predicts 10,311 of 20,000 branches when updates come 6 cycles after the prediction, and
9,218 when they come 40 cycles after, against a floor of 8,000 at both latencies.

Mutants of sav_tage
^^^^^^^^^^^^^^^^^^^

``dv/mutants/mutants_tage.tsv`` holds 30 rows, 15 in control and 15 in data logic. M32, M34,
M36, M37 and M38 stay from the first draw, and M34 follows its line into the forwarding
wrapper ``sav_ram_1r1w_forward``, which the tagged, GEHL, base and far-target tables share.
M31, M33 and M35 left when their lines were renamed. M39 to M63 were drawn with
``--per-unit tage=25:13``. Each row runs ``test-tage-directed`` and then ``test-tage-random``
(builds d32, d8 and d16), which stop at the first failing run.

M63 (the loop predictor's lowest-hit search without way 0) survived every sav_tage test. At
most one way of a set can hit, because training allocates a tag only where no way holds it,
so the priority of that search was never used. The search is now an OR of the hitting way
numbers, the checker asserts that at most one way hits, and M63 left with its line. M64,
drawn in its place, did not build (a generate loop one pass too far reads past a constant
array) and left, and M65 was drawn and is killed by ``test-tage-directed``.

M36 and M37 are proved equivalent by eqy at the three builds of their tests and waived.
Verilator wraps M37's constant index 8 onto column 0 of the row, while synthesis drops the
write, so its simulated verdict depends on the random sequence. Neither Verilator nor slang
warns about such an index.

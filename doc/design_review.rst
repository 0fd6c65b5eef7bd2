Design review
=============

The plan was reviewed twice before and during the RTL work. Each reviewer had only the
requirements and the plan, worked concrete cases through it, and reported only faults that
came with a failing case. Every fault below was fixed in the plan, and the last column names
the test or run that covers it. Where that test still fails on the design, the README's
known issues say so. Rows S1 to S5 come from the second review, and rows T1 to T8 from a
third review of the prefetch rules (probe back-pressure, overflow of prefetched lines into
the array, pointer return and re-scan after an ITLB miss), which read only the requirements
and the specification. That review also listed places where requests meet and the
specification gave no outcome. Rows G1 to G6 close them, and row G7 is a fault of the design
found while closing G2. Row G8 is a fault of the re-scan rule that ``test-target-itlb-reach``
showed on other seeds.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - row
     - failing case
     - severity
     - fix
     - covering test or run
   * - R1
     - A requester joins a prefetch MSHR after beat 0 has gone to a PB half. The fill turns
       toward the array, beat 1 lands in a victim way whose other bank keeps old bytes, and the
       joined request waits for a beat that has passed.
     - data corruption, hang
     - Every MSHR has a 64-byte line buffer. Late requesters read the beats already there, and
       the destination is chosen at retirement.
     - ``test-icache`` and ``test-icache-smoke``: a walk and fetches joining a prefetch MSHR
       between the beats of one line, with the data delivered and later hits checked, and
       ``test-corner-merge-beats`` at the top level.
   * - R2
     - Two fills to one set both pick way 2 and interleave beats, or 24 prefetch MSHRs take
       beat 0 before any beat 1 and need 24 PB halves for 16 slots.
     - data corruption, hang
     - The way or PB slot is chosen at retirement and the whole line is written at once from
       the line buffer. RREADY stays high.
     - ``test-icache`` and ``test-icache-smoke`` with beat 0 of every ID first and two fills to
       one set, at 4 and 24 MSHRs and 4 and 16 PB lines, and ``test-top-straight`` and
       ``test-top-straight-small`` in the same interconnect mode.
   * - R3
     - The lookup for chunk 1 of a cold line compares MSHRs before chunk 0's allocation is
       visible, so a second MSHR and a second AR go out for one line.
     - protocol violation
     - One lookup pipeline for all clients, comparing against allocations still in flight.
     - ``test-top-r3`` (both chunks of a cold line back to back). The interconnect model
       fails any test that sees a second AR for a line in flight, with the prefetch engine on
       in every top-level test.
   * - R4
     - A translation for page P1 returns after a redirect to page P2 and is used for P2.
     - data corruption
     - Requests carry the redirect epoch, and answers from an older epoch are dropped.
     - ``test-top-r4`` with long MMU walks answered after a redirect.
   * - R5
     - The boot redirect names block 0 of an empty FTQ and makes a phantom block, and an
       exception on the first instruction of a block waits for a commit that never comes.
     - hang
     - The redirect carries a keep flag. A dropped block goes with all younger ones, and the
       boot redirect drops.
     - ``test-ftq`` (keep and drop at every position) and ``test-top-r5`` (boot, exceptions
       on the first and a later instruction of a block).
   * - R6
     - The boot redirect arrives while the synchronizer still holds reset and is lost.
     - hang
     - An init-done output, with the cycle counts in the specification.
     - ``test-top-reset``, with the redirect in the first cycle of init-done and AC and APB
       accesses in the first cycle they are allowed.
   * - R7
     - A prefetch probe read, a promotion write and a fetch tag read per line give three
       single-port tag cycles per two delivery cycles, a ceiling of 21.3 bytes per cycle.
     - missed target
     - Two tag banks of 1R1W macros, a line memo at the fetch port, and streaming lines read
       from the line buffer or the PB.
     - ``test-target-sequential`` (delivery rate) and ``test-icache-smoke``, which counts no
       fetch tag read for 32 streamed lines. Tag reads are not visible at the top-level
       ports.
   * - R8
     - One snoop per cycle to lines not held meets the 12-cycle bound but takes every tag read
       cycle, so nothing is delivered.
     - hang
     - At most one snoop is accepted every 4 cycles. A prefetch probe that loses the tag port
       to a snoop is held by its ready signal, and an accepted probe waits in the retry queue
       until it can allocate.
     - The snoop bound and the 4-cycle spacing are assertions in every simulation, and
       ``test-icache`` and ``test-top-r8-flood`` offer a snoop every cycle while fetch streams.
       ``test-icache`` also holds probes back behind snoops and demand misses and checks that
       every accepted probe brings its line.
   * - R9
     - Training needs a read and a write of the one-port gshare table, which halves the BPU
       rate on a one-block taken loop.
     - missed target
     - gshare on 1R1W macros with the prediction row kept in the FTQ, and BTB ways in separate
       macros with the way carried by each write.
     - ``test-bpu`` and ``test-top-r9``, a tight taken loop at one block every 2 cycles while
       training runs.
   * - R10
     - The cold-BTB figure counted a branch only if fetch never waited, so a chain of calls
       scored zero while the BPU walked.
     - missed target, by definition
     - A branch counts when a correct entry was in the BTB or FIFO, or installed by a walk,
       before fetch requested its chunk. Cycles lost behind walks are reported beside it.
     - ``test-target-cold-btb`` and ``test-target-cold-btb-far-calls``.
   * - S1
     - After code is rewritten and fence.i keeps the BTB, a stale entry ends block [X, X+2)
       inside a 4-byte instruction. Fetch either splices halves from X and the target into a
       false instruction or delivers nothing for the block, and the commit pointer stops.
     - data corruption, hang
     - Fetch checks each block end against instruction boundaries. A block ending inside an
       instruction is cut before it, the BTB entry is removed, and prediction restarts at the
       cut instruction.
     - ``test-fetch`` resteer cases, and ``test-top-fence-i`` and ``test-top-s1-rewrite``,
       which rewrite a compressed jump into a 32-bit instruction followed by fence.i.
   * - S2
     - A walk that faults on the page after a branchless line pushes a fallback block ending
       at the line end, which is the middle of a straddling instruction. The next block
       starts on its upper half.
     - data corruption
     - When S's line was parsed, the fallback block ends at the first instruction boundary at
       or past the line end. A fault on the straddling half is reported in the same block.
     - ``test-bpu-walk``, a fault on the page after a branchless line that ends in a
       straddling instruction.
   * - S3
     - Fetch reads chunk 0 of line A through way 2 and records it in its line memo. A snoop
       invalidates A and a wrong-path fill installs line B into way 2. Chunk 1 of A is read
       through the memo and returns B's bytes, or still hits A after the snoop was answered.
     - data corruption
     - The memo sits at the cache's fetch port and is cleared by a redirect, fence.i, kill, an
       invalidating snoop of its line and any install into its set.
     - ``test-icache-smoke`` memo cases, and the no-hit-after-invalidation property
       (assertion in every simulation, bounded proof in ``make formal``).
   * - S4
     - Decode stalls for 60 cycles while prefetches stream into a 16-line PB. Unread lines
       are evicted, fetch misses on them, and the prefetch engine keeps evicting the next
       ones because its pointer never moves back.
     - missed target
     - Prefetch pauses while the PB is full of lines that a prefetch brought and fetch has
       not read. Those marks clear on a redirect, and once the L1-I has looked up fetch's last
       request for the block that marked them, which may be after the fetch pointer has moved
       on. Lines that walks bring go to the array. A line that would retire into a PB full
       of unread lines is installed in the array instead, so no unread line is evicted. A
       demand miss on a line that prefetch has passed returns the prefetch pointer to fetch.
     - ``test-top-s4-stall``, a 60-cycle decode stall while streaming, which checks the
       recovery time and that no line is read more than twice, ``test-top-s4-reads``, the
       same stall at 20 points, which checks that no line is read twice around it,
       ``test-top-walk-reads-small``, a pass of walked blocks at the smallest sizes with no
       line read twice, ``test-icache``, which prefetches more lines than the PB holds and
       reads each of them once, and ``test-pfe-rules`` for the pointer return.
   * - S5
     - The coverage figure counted every PB hit, including lines that walks brought, so it
       could read 175% with 25% real coverage.
     - wrong measurement
     - The PB-hit counter counts only lines that a prefetch brought, and the merge counter
       only demand lookups that join a prefetch MSHR. The figure counts, with prefetch on,
       only the accesses that were demand misses with prefetch off.
     - ``test-target-coverage``, which follows each such access from one run to the other.
   * - T1
     - A prefetch translation for page P1 is answered after a fetch resteer has flushed the
       entries and the BPU has pushed a new block on page P0 into the same entry, so fetch
       would use P1's PPN.
     - data corruption
     - No change. Resteers advance the translation epoch like redirects, so the late answer
       is discarded, and an FTQ translation record is written only when its VPN matches the
       entry. The review worked from a sentence of the specification that left this out.
     - No test builds a late answer after a resteer. The rule was checked by reading the
       translation arbiter's flush and the FTQ's VPN match.
   * - T2
     - The line memo points at a PB slot whose line was promoted and whose slot was reused,
       so chunk 1 reads another line.
     - data corruption
     - No change. The memo holds array lines only, and an install or promotion into its set
       clears it.
     - ``test-icache-smoke`` memo cases.
   * - T3
     - Prefetch MSHRs of the old path retire after a redirect as unread PB lines. Fetch never
       reads them, so the PB-full pause holds prefetch back until the next redirect, and a
       resteer leaves wrong-path lines unread as well.
     - missed target
     - Fixed. Each prefetch MSHR and retry entry carries a path mark, set for a probe accepted
       after the last redirect or resteer and cleared by the next one, which also clears the
       unread marks of the PB. A line whose MSHR has lost its mark enters the PB as evictable,
       and a probe of the new path that finds an old line marks it again. The PB-full flag is
       low from the second cycle after a redirect or resteer until PbLines new-path lines wait
       unread, and old lines are replaced first. The checker's assertion
       ``pb_full_after_path_change`` holds the first rule in every simulation.
     - ``test-icache-review`` (old path, at 24 and 4 MSHRs): every MSHR holds a prefetch at a
       redirect, the flag stays low until PbLines new-path lines have arrived, the PB then holds
       only unread new-path lines, fetch reads every new line without a read, and the old lines
       are read again.
   * - T4
     - A rewind in the cycle in which fetch passes a prefetch pointer level with it would
       leave the prefetch pointer behind fetch.
     - protocol violation
     - The rewind always gives the prefetch pointer the fetch pointer's next value, and the
       specification says so.
     - FTQ pointer-order proof with the rewind input left free (``make formal``), and the
       rewind assertions of the FTQ checker.
   * - T5
     - Prefetched lines that overflow into the array are counted neither as PB hits nor as
       merges, so the coverage counters read low after a long decode stall.
     - miscount
     - Fixed. A prefetched line installed in the array for lack of PB room keeps a mark beside
       its valid bit until its first fetch hit, which the PB-hit counter counts.
       ``test-target-coverage`` read 89.6% by the counters before the fixes of rows T3, T5 and
       T6 and 93.5% after them. With this count left out of the fixed design it reads 92.1%,
       so the count adds 51 hits (1.3 points) and the other two fixes the rest. With the fix of
       row T8 as well, the present design reads 93.1%.
     - ``test-icache`` (PB capacity case, each prefetched line counted once, also those in the
       array) and ``test-icache-review`` (old path).
   * - T6
     - In a two-line loop fetch reads the tags every cycle, so the probe port stays not ready
       and the retry queue never issues until the loop exits.
     - missed target
     - Fixed. A waiting probe counts the tag reads that it loses to fetch, fetch replays and
       walks while a prefetch could allocate, and after 8 of them it goes ahead of those
       requests until it is looked up. The specification gives the rule and its bound. The
       checker's assertion ``probe_losses_bound`` holds the count in every simulation.
     - ``test-icache-review`` (loop, at 24 and 4 MSHRs): a loop over both chunks of two resident
       lines reads the tags in every cycle, and each exit-path probe is taken by its ninth
       offered cycle while the loop runs.
   * - T7
     - In one cycle the prefetch engine withdraws a held probe (disable or resteer) and drops
       another line on a translation miss, but reports one drop.
     - miscount
     - Fixed. The engine's drop event is a count, and a withdrawn probe and a failed answer
       in one cycle add 2 (``DropCountWidth`` is 3, so the sum with the L1-I's two drops
       fits). A failed answer in the cycle in which the enable goes low, the only cycle in
       which it can meet a withdrawal, is counted, because its lines are dropped with the
       queue in that cycle. Answers in a flush cycle are discarded and never meet one.
     - ``test-pfe-rules`` (back-pressure: a miss answered as the enable goes low counts 2 in
       one cycle), and the drop assertions of the engine's checker.
   * - T8
     - A pointer return after fetch's last request of block B passes over block B+1, which
       fetch has not touched, so B+1's lines become demand misses.
     - missed target
     - Fixed. Fetch sends the engine its place in the block at the fetch pointer (whether a
       chunk was requested and the next chunk's VA). After a return the engine lists that
       block from the first line that fetch has not requested, lists a block that fetch has
       not touched whole, and passes over only a block whose lines fetch has all requested.
     - ``test-pfe-rules`` (return over the fetch block: untouched, first line requested,
       both lines requested) and ``test-top-return-untouched``, which requires lines of
       untouched fetch blocks to be probed after returns.
   * - G1
     - Gap. The specification did not say which probes the L1-I retry queue takes, how long it
       keeps them or what removes them. Read one way, a retried probe whose line fetch has read
       meanwhile is read a second time, and a resteer or a snoop of the line drops it without a
       count.
     - gap (duplicated read, miscount)
     - No change to the design. The specification now gives the rule. A probe that found no
       holder and could not allocate, or found a poisoned MSHR, joins the queue. The oldest
       entry is looked up again when the tags and MSHR allocation are free, and a line that
       arrived meanwhile ends it as a hit. Only a redirect removes waiting probes, each counted
       as dropped, and a resteer, the enable going low, a full PB and a snoop leave them.
     - ``test-icache-gaps`` (retry scope, at 24 and 4 MSHRs): a probe waits in the retry queue
       while fetch reads its line (one read, no drop), while a redirect comes (no read, one
       drop), and through a resteer and an invalidating snoop (one read, no drop). Its full
       retry case fills both entries, which leave in order, or which a redirect drops with a
       count of two.
   * - G2
     - Gap. The specification did not say whether a probe that finds its line in a poisoned
       MSHR joins it, waits or starts a new miss, or what is counted, nor what a probe does
       with an MSHR that got an error response.
     - gap (lost prefetch, miscount)
     - The specification now says that the probe waits in the retry queue and allocates a new
       MSHR once the poisoned one has retired, counting nothing beyond the issued probe. A
       probe of an MSHR that got an error response and is not poisoned ends there, and is not
       counted as dropped. The design follows the first rule since the fix of row G7.
     - ``test-icache-gaps`` (errored MSHR) and ``test-icache-poisoned-probe`` (poisoned MSHR).
   * - G3
     - Gap. The specification said that a dropped prefetch is counted once, without saying
       whether the dropped-prefetch counter counts lines or requests. A translation miss on a
       page where the block has four lines could read as one or four.
     - gap (miscount)
     - No change to the design. The counter counts requests: one for each probe that the
       engine withdraws or a redirect drops in the L1-I (one line each), and one for each
       prefetch translation answered with a miss or fault, however many lines the block has
       on that page, also when a return has already removed them. Up to four drops fall in a
       cycle, and each is counted (row T7).
     - ``test-pfe-rules``: back-pressure (two-line blocks, drops equal translation misses),
       re-scan (six one-line blocks, six drops), requests that meet (a four-line block counts
       one), and ``test-icache-gaps`` (a redirect drops one per waiting probe).
   * - G4
     - Gap. The specification said that a redirect or resteer wins over a pointer return, but
       not where the prefetch pointer ends or whether the next block is passed over, nor what
       happens when the demand-miss return and the re-scan return fall in one cycle.
     - gap (missed prefetch)
     - No change to the design. A demand miss in the cycle of a redirect or resteer makes no
       return, the prefetch pointer goes where the redirect sends the other pointers, and the
       block there is listed. The two returns in one cycle make one return to the fetch
       pointer's next value, and the block there is listed as in a re-scan.
     - ``test-pfe-rules`` (requests that meet), and ``test-ftq``, whose random stimulus gives
       rewinds in redirect and resteer cycles against its pointer model.
   * - G5
     - Gap. The specification did not say whether a probe accepted in the cycle of a redirect
       is kept or dropped, or how it is counted.
     - gap (miscount)
     - No change to the design. The L1-I ready does not depend on the redirect, and a probe
       accepted in that cycle is kept like a retry issued in it. Its line is read if no holder
       has it, and it counts as issued and not as dropped. A probe offered and not accepted in
       that cycle is withdrawn and counted as dropped.
     - ``test-pfe-rules`` (requests that meet: issued, not dropped, for a redirect and a
       resteer), and ``test-icache-gaps`` (a probe taken in a redirect and in a fence.i cycle
       is read once and nothing is dropped).
   * - G6
     - Gap. The specification used the 48-cycle LLC latency as the MSHR turnaround in its
       Little's law figures (24 lines in 48 cycles, 32 bytes per cycle), while
       ``test-target-sequential`` measured 28.98 bytes per cycle, which is 24 lines every 53
       cycles. It did not say between which events the turnaround is measured or how it
       relates to the 40-cycle retirement bound.
     - wrong figure (target reasoning)
     - The turnaround is measured at the ports, from the AR handshake of a read to the next AR
       handshake with the same ARID, and is L + 5 cycles (53 at 48). Every MSHR carrying a line
       per turnaround gives a ceiling of 28.98 bytes per cycle against the target of 28, so a
       streaming MSHR must retire within three cycles of its last beat. The 40-cycle bound
       guards progress only, and a turnaround at the bound would be 91 cycles.
     - ``test-icache-gaps`` (turnaround, at 24 and 4 MSHRs, LLC fixed at 48 cycles) and
       ``test-target-sequential``.
   * - G7
     - A prefetch MSHR of line L is poisoned by an invalidating snoop between its AR and its
       last beat, and a probe of L is accepted while that MSHR is in flight. Expected: the
       probe waits, L is read again after the first RACK, and fetch then finds L in the PB.
       Seen: the probe ends as an MSHR hit, L is read once, and fetch's later read of L is a
       demand miss.
     - missed prefetch
     - Fixed. In the probe outcome of the lookup, a compare hit on an MSHR whose poison bit is
       set sends the probe to the retry queue without asking for an MSHR. It is looked up
       again until the poisoned MSHR retires, and then allocates a new one. The checker's
       assertion ``poisoned_probe_waits`` holds the rule in every simulation.
     - ``test-icache-poisoned-probe`` at 24 and 4 MSHRs: L is read twice, the second time
       after the first RACK, nothing is dropped, and fetch's read of L is no demand miss.
   * - G8
     - At the end of the sequential loop with 32 translations, prefetch translations of the
       last page, of the short page that holds the loop branch and of the loop head's page
       all miss before fetch translates the last page. The engine kept the last two pages
       dropped, so the third replaced the first, the demand answer of the last page made no
       return, and 56 of its lines were demand misses.
     - missed prefetch
     - Fixed. The engine keeps the first two pages dropped since the last redirect, resteer
       or return, because fetch reaches the oldest first and its return lists the later
       pages again. An answer whose block a return has removed from the queue is not
       remembered, so the requests in flight at a return cannot fill the list.
     - ``test-pfe-rules`` (re-scan over three dropped pages, and answers after the return)
       and ``test-target-itlb-reach``, which passes on seeds 1 to 21 and in the coverage
       build.

The B1 to B0 loop was estimated at 2.8 to 3.1 ns. The plan adds the fall-through per way
beside the compare, and synthesis must confirm it. The FTQ holds about 8 Kbit, kept as
per-entry registers because of its read ports.

sav_tage review
---------------

The plan of the TAGE-SC-L predictor was reviewed once before its RTL by a reviewer who had
no part in it and read the requirements, the front-end plan and the predictor plan. Five
faults came with a failing case. A sixth was found while fixing TR1. TR7 and TR8 were found
by a later review of the RTL against the specification. TR9 and TR10 came up when sav_tage
was made a build option of ``sav_top``, each from a case worked through the BPU's use of
its ports. The specification ``doc/tage.rst`` holds the fixed rules, and the TAGE build
section of ``doc/interface.rst`` the BPU's.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - row
     - failing case
     - severity
     - fix
     - covering test or run
   * - TR1
     - Block A ends in a conditional, and B1 pushes its not-taken bit in the cycle in which
       B0 predicts A's fall-through R. R's checkpoint left that push out, so a redirect that
       keeps R erased A's bit. With the push counts in a macro, a restore read its count a
       cycle late, and the next predict recorded a wrong-path count.
     - corrupted history
     - A push applies to the predict of its own cycle, and the checkpoint is the count after
       that push. Push counts sit in per-ID flops, and a restore is registered, so the first
       predict after it comes in the next cycle.
     - ``make formal`` (fold invariant and restore exactness of ``sav_tage_hist``), the
       checker's restore assertion in every simulation, ``test-tage-directed`` case
       ``tr1`` (predict with a push, predict after a restore), and in the TAGE build of
       ``sav_top`` the history checker of every top-level test, which compares each
       committed block's prediction-time history with the committed outcomes before it.
   * - TR2
     - Savona-IFU predicts in nearly every cycle, so a queued update waited 8 cycles and then
       read in a cycle whose prediction was accepted from the update's rows. Four entries at
       nine cycles each served under half an update per cycle.
     - wrong prediction state, dropped training
     - Predict ready goes low, from a flop, in the cycle an update takes. Updates that change
       no entry by their record's values end without a read. A cycle that starts with the
       queue full is stolen for its head, so no update is dropped, and the predictor loses at
       most one cycle for each queued update.
     - ``test-tage-directed`` case ``tr2`` at 32 and 8 IDs (a predict and an update every
       cycle), which prints its predict rate, ``test-tage-random`` with update bursts, the
       checker's assertions that no P0 read meets an X0 read and that the queue never
       overflows, and the trained-update and stolen-cycle counts of the TAGE-build
       top-level tests.
   * - TR3
     - The FTQ is full, B0 stops and P1 holds block S while an update reads its rows in the
       idle cycle. When the hold ends, P1 forms S's prediction from the update's rows.
     - wrong prediction state
     - P1 is never held. A prediction that cannot enter a held, full P2 is dropped and
       predicted again.
     - ``test-tage-directed`` cases ``tr3`` and ``meet_p1_held``, with every P2 result
       checked against the model.
   * - TR4
     - At FTQ depth 8 a commit frees the slot of the committed block, and the waiting
       prediction is accepted into it in the next cycle. The queued update then read the new
       block's record and trained its entries with the old outcome.
     - wrong prediction state
     - The record is read in the update's port cycle and copied into the queue entry.
     - ``test-tage-directed`` case ``tr4`` at 32 and 8 IDs, whose model takes each write's rows
       from the committed ID's own record, and ``test-top-ftq-full-tage`` (FTQ depth 8, the
       back end holding the FTQ full, the same model checking every table write).
   * - TR5
     - P1 added the SC bias select, a three-input add and the threshold compare after the
       use-alt select (about 3.35 ns), and 12-bit tags made 136-bit rows.
     - timing miss
     - The SC sums and threshold compares for both TAGE directions and both confidence
       classes run beside the tag compares, so only selects follow the TAGE direction. Tags
       are at most 11 bits.
     - ``make synth UNIT=sav_tage`` at the default size (see the README).
   * - TR6
     - Restoring to the B2 block on a taken prediction is registered and costs a cycle after
       every taken conditional, so one block every second cycle after a taken branch cannot
       hold.
     - missed target (prediction rate)
     - A flip port inverts the newest bit in the cycle of the B2 decision, which costs one XOR
       per fold.
     - ``test-tage-directed`` case ``flip``, and the rates of ``test-bpu-tage`` and
       ``test-top-r9-tage`` in the TAGE build.
   * - TR7
     - A loop of trip count 5 alternates with a random branch, and 12 or more accepted IDs
       wait for their updates. The committed count returns to 0 only when an exit commits,
       so while a predicted exit is in flight the next predictions count the iterations of
       the previous run and predict the exit at 11 instead of 5. The mispredicted exit then
       invalidates the entry. In a probe run of 20,000 cycles the loop part was used 9,716
       times with 4 waiting IDs and the loop branch mispredicted 27 times, against 191 uses
       and 129 mispredictions with 12 waiting IDs.
     - lost accuracy on short loops
     - The iteration now starts again after the youngest live exit of the entry on the
       predicted path. Each ID keeps an exit bit, set from the final direction at its
       accept and from the pushed direction of a restore that keeps it, and P1 counts only
       the live hits younger than the youngest live exit, adding the committed count when
       none is live. The loop's own exit flag would not do, because while the trip is
       learnt its in-flight flags drift out of step with the loop and never come back with
       an exit always live. With the count fixed, an entry allocated with the wrong
       direction never reached confidence 3 to be invalidated, so a run that ends with a
       count other than a learnt (non-zero) trip count now invalidates the entry.
     - ``test-tage-short-loop``: the loop part predicts 10,311 of 20,000 branches at a
       6-cycle update latency and 9,218 at 40 cycles (floor 8,000). The ``make formal`` tasks
       ``loop_restore_prove`` and ``loop_restore8_prove`` (restore exactness of the
       count).
   * - TR8
     - P2 is valid with a live ID, hold is high and accept is high. The P2 rule said that P2
       leaves whenever accept is high, while the error rules said that a rejected accept
       changes no state. The RTL keeps P2 and drops P1.
     - contradiction in the specification
     - The P2 rule now counts a rejected accept as no accept, as the RTL does.
     - No test builds the case on purpose.
   * - TR9
     - Savona-IFU keeps every pushed block's prediction, because a redirect may name any
       block. sav_tage frees an ID only by its update, in ID order, so a block with no
       conditional branch had to send an update with some direction, which trained the
       tables on jumps and fall-through blocks and allocated entries for them.
     - wrong prediction state (lost accuracy)
     - The update port has a train input. An update with train low only retires its ID.
       The BPU sends one update per committed block and trains only when the block's
       terminating branch is conditional.
     - ``test-tage-random`` (about a quarter of the updates retire only, checked against the
       model), and the reference-model monitor of every TAGE-build top-level test.
   * - TR10
     - An exception or interrupt drops block R, which B2 holds but has not yet pushed, so R
       is the FTQ tail. sav_tage has no record of R, so a restore of R is a protocol error
       and is ignored, and the bit that B1 pushed for R stays in the history. With a full
       FTQ, R has the ID of the oldest live block, and keeping R's prediction for the restore
       overwrites that block's record.
     - corrupted history, protocol error
     - In that flush cycle the BPU keeps R's prediction in P2 and restores R as dropped,
       which sav_tage allows in one cycle (the accept comes first). With B2 empty, no bit
       of a block after the FTQ tail has been pushed, and nothing is restored. When the FTQ
       is full at the start of the cycle, R's ID stays live to the end of the cycle even if
       the oldest block commits in it, so the BPU accepts nothing and restores the block
       before the tail as kept. A restore returns to that block's P0 history without its own
       bit, so the BPU pushes the bit again from a register that every FTQ push and kept
       flush writes. With room in the FTQ, R's ID is free, also while B2 waits for a walk.
     - ``test-top-flush-b2-tage`` at FTQ depth 8. After a redirect the back-end model takes
       an interrupt at the same instruction 1 to 6 cycles later, which drops the FTQ tail
       again while the BPU predicts it. A monitor at the ports of sav_tage and the FTQ push
       counts the flushes whose block waited in B2 after a push for it and checks the accept
       and the dropped restore of each. The test requires 30 and reached 53 (85 with the
       block in B2, of 237 flushes of the tail), and the history checker compared every
       committed block. ``test-top-flush-b2-full-tage`` builds the case with a full FTQ.
       The back-end model takes its interrupt only when the last block was predicted
       correctly, as a real back end redirects a mispredict first. It requires 20 and
       reached 88 (130 with a full FTQ, 53 of them pushing a bit), with 3,267 blocks
       compared. No test meets the full case with a commit in the flush cycle. The BPU
       checker asserts in every TAGE-build test that each kept prediction carries the
       tail's ID, that no live FTQ block holds it and that sav_tage never flags an error.

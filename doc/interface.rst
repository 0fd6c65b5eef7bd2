Savona-IFU interface specification
==================================

Savona-IFU predicts basic blocks into a fetch target queue (FTQ), fetches them from a
coherent L1 instruction cache and hands decode up to 32 bytes of 16-bit parcels per cycle.
This note gives what is seen at the ports of ``sav_top``: the signals, their timing, the
outcome wherever two requests meet on one address or resource, and the reset behaviour.
Types and widths are those of the package ``sav_pkg``.

Every port is synchronous to ``clk_i`` (333 MHz in the reference flow). ``rst_ni`` is
active low and asynchronous. Addresses are 48 bits (Sv48), pages are 4 KiB and lines are
64 bytes. A chunk is an aligned 32 bytes, which is one data-bank word, one ACE read beat
and the most that one decode packet holds.

Parameters
----------

================= ======= ============ ==============================================
parameter         default tested range meaning
================= ======= ============ ==============================================
BtbEntries        4096    1024 to 4096 BTB entries, 4-way
FtqDepth          32      8 to 32      FTQ entries, a power of two
MshrCount         24      4 to 24      miss status holding registers
PbLines           16      4 to 16      prefetch buffer lines
UseTage           0       0, 1         1 selects sav_tage as the direction predictor
                                       (the TAGE build), 0 the gshare table
TageTaggedEntries 1024    256, 1024    entries of each sav_tage tagged table, used
                                       only in the TAGE build
================= ======= ============ ==============================================

Normal operation
----------------

After reset, the IFU sweeps its BTB and direction tables and then raises
``ifu_be_init_done_o``.
The back end sends the boot redirect, which names block 0 and drops it. From then on the
IFU pushes predicted blocks into the FTQ, fetches their chunks and delivers decode packets
in program order. The back end compares what it receives with the architectural path. On a
wrong path it sends a redirect, and for every committed block it sends commit updates,
which train the predictors and free FTQ entries. Misses go out as ACE ReadClean bursts, and
the interconnect snoops the cache when another master writes a line.

Block IDs
---------

A block ID is the FTQ entry index with a wrap bit above it, right-aligned in 6 bits. An FTQ
of depth D uses the low log2(D)+1 bits, and the upper bits are zero. Blocks are numbered in
program order modulo 2D. After reset the commit, fetch, prefetch and tail pointers are all
block 0.

The prefetch pointer is never behind the fetch pointer and moves with fetch when fetch
passes it. In a cycle with the prefetch engine's rewind (``pfe_ftq_rewind``) and no redirect
or resteer, the prefetch pointer takes the fetch pointer's next value. A prefetch pointer
ahead of fetch moves back to it, and one level with fetch moves along with it.

FTQ entries
-----------

An FTQ entry holds one predicted block. The BPU writes every field at the push, and the
push clears the entry's two translation slots.

=================== ===================================================================
field               meaning
=================== ===================================================================
start               VA of the block's first parcel
length              parcels from start to the end of the block
next_pc, taken      predicted next block start, and whether the block ends in a branch
                    predicted taken
branch_type         type of the terminating branch (br_type_e), BR_NONE for a
                    sequential block
btb_miss            BTB-miss flag, set when B1 found the start in neither the BTB nor the
                    prefetch FIFO, so that a probe walk produced the block
btb_hit, btb_way    the BTB way that hit, for training
ghist, gshare_row   global history before the block and the gshare row read for it (not
                    kept in the TAGE build)
ras                 RAS top index and top value before the block
translations        two slots, for the page of start and the page after it, written by
                    the prefetch engine
=================== ===================================================================

A block that a probe walk produced carries the flag, and so does the sequential block
pushed when a walk ends on a translation fault or a bus error. A kept resteer rewrites
length, next_pc, taken and branch_type, and a kept redirect rewrites next_pc and taken.
Neither changes the flag, which stays as pushed until the entry is freed.

Committed BTB miss
^^^^^^^^^^^^^^^^^^

A block retires from the FTQ on its commit update with ``last`` set. If that update comes
in cycle C and the block's flag is set, the FTQ raises the committed-BTB-miss event to
sav_csr in cycle C+1, from a flop. Each flagged block raises it once, because only its last
update retires it. Updates without ``last`` raise nothing, and a redirect or resteer in
cycle C does not change the event. A block dropped by a redirect never retires and is
never counted. The event is the same in the gshare and TAGE builds. Counter 16 counts it
(see APB registers).

Port list
---------

Clock, reset and initialization
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

================== === ===== =========================================================
port               dir width meaning
================== === ===== =========================================================
clk_i              in  1     core clock
rst_ni             in  1     asynchronous reset, active low
ifu_be_init_done_o out 1     initialization ended; redirects and commits are accepted
================== === ===== =========================================================

Back end
^^^^^^^^

======================= === ========== ===========================================
port                    dir type       meaning
======================= === ========== ===========================================
be_ifu_redirect_valid_i in  1          redirect this cycle
be_ifu_redirect_i       in  redirect_t cause, target, block ID, keep and branch fields
be_ifu_commit_valid_i   in  1          commit update this cycle
be_ifu_commit_i         in  commit_t   block ID, last, branch fields
======================= === ========== ===========================================

Decode
^^^^^^

================ === ============ ======================================
port             dir type         meaning
================ === ============ ======================================
ifu_dec_valid_o  out 1            packet valid
ifu_dec_packet_o out dec_packet_t packet
dec_ifu_ready_i  in  1            decode takes the packet this cycle
================ === ============ ======================================

Translation
^^^^^^^^^^^

==================== === ============ =====================================
port                 dir type         meaning
==================== === ============ =====================================
ifu_mmu_req_valid_o  out 1            request valid
ifu_mmu_req_o        out xlate_req_t  VPN and kind (demand or prefetch)
mmu_ifu_req_ready_i  in  1            MMU takes the request
mmu_ifu_resp_valid_i in  1            response valid, one per request, in order
mmu_ifu_resp_i       in  xlate_resp_t PPN and result
==================== === ============ =====================================

ACE master
^^^^^^^^^^

The read address, read data and snoop channels are used. The write channels are tied off.

================== === ======== ==================================================
port               dir type     meaning
================== === ======== ==================================================
ifu_ace_ar_valid_o out 1        ARVALID
ifu_ace_ar_o       out ace_ar_t AR payload
ace_ifu_ar_ready_i in  1        ARREADY
ace_ifu_r_valid_i  in  1        RVALID
ace_ifu_r_i        in  ace_r_t  RID, RDATA (256 bits), RRESP (4 bits), RLAST
ifu_ace_r_ready_o  out 1        RREADY, high whenever out of reset
ifu_ace_rack_o     out 1        RACK
ace_ifu_ac_valid_i in  1        ACVALID
ace_ifu_ac_i       in  ace_ac_t ACADDR, ACSNOOP, ACPROT
ifu_ace_ac_ready_o out 1        ACREADY
ifu_ace_cr_valid_o out 1        CRVALID
ifu_ace_cr_o       out ace_cr_t CRRESP
ace_ifu_cr_ready_i in  1        CRREADY
ifu_ace_cd_valid_o out 1        CDVALID, always low
ifu_ace_cd_o       out ace_cd_t zero
ace_ifu_cd_ready_i in  1        ignored
ifu_ace_aw_valid_o out 1        AWVALID, always low
ifu_ace_aw_o       out ace_aw_t zero
ace_ifu_aw_ready_i in  1        ignored
ifu_ace_w_valid_o  out 1        WVALID, always low
ifu_ace_w_o        out ace_w_t  zero
ace_ifu_w_ready_i  in  1        ignored
ace_ifu_b_valid_i  in  1        ignored
ace_ifu_b_i        in  ace_b_t  ignored
ifu_ace_b_ready_o  out 1        BREADY, always high
ifu_ace_wack_o     out 1        WACK, always low
================== === ======== ==================================================

APB
^^^

================= === ========= ==========================================
port              dir type      meaning
================= === ========= ==========================================
apb_ifu_psel_i    in  1         PSEL
apb_ifu_penable_i in  1         PENABLE
apb_ifu_req_i     in  apb_req_t PADDR (12 bits), PWRITE, PWDATA (32 bits)
ifu_apb_prdata_o  out 32        PRDATA
ifu_apb_pready_o  out 1         PREADY
ifu_apb_pslverr_o out 1         PSLVERR
================= === ========= ==========================================

Redirect
--------

A redirect is valid only, with no ready, and is accepted in every cycle after init-done.
It takes effect in all units in the next cycle: the first block predicted after it starts
at ``target``, and no packet of the flushed path is offered from the cycle after the
redirect on.

===================== ========================================================
field                 meaning
===================== ========================================================
cause                 CAUSE_MISPREDICT, CAUSE_EXCEPTION or CAUSE_FENCE_I
target                the next PC of the correct path
block_id              block R, which must lie in [commit, fetch]
keep                  R stays in the FTQ and only its successors are flushed
branch_pc             mispredict only: PC of the branch that resolved
branch_type           mispredict only: its type (br_type_e)
branch_compressed     mispredict only: the branch is a 16-bit instruction
taken                 mispredict only: the branch's outcome
===================== ========================================================

A kept R has its next PC set to ``target`` and its taken flag set to ``taken``. The tail,
fetch and prefetch pointers go to R+1, and the back end then sends R's last commit update.
A dropped R goes with everything younger, and the pointers go to R. The back end keeps R
for a mispredict or fence.i. For an exception or interrupt it keeps R when an instruction
of R before the faulting one commits, and drops R otherwise. The boot redirect is an
exception redirect that drops R = 0.

A fence.i redirect also clears every L1-I valid bit and the prefetch buffer in the next
cycle and poisons every MSHR, so no line fetched before it is used after it. The BTB is
kept. The back end must also redirect after sfence.vma and after a write to satp, because
the IFU holds translations in its FTQ and fetch page register, and every redirect drops
them.

A redirect with R outside [commit, fetch], or any redirect before init-done, is a back-end
protocol error. It is caught by an assertion and the IFU does not recover from it.

Commit update
-------------

A commit update is valid only, at most one per cycle, in program order. The back end sends
one update for every committed control transfer (``branch_valid`` set) and marks the final
update of each block with ``last``. A block that commits no control transfer gets one
update with ``branch_valid`` clear and ``last`` set. The commit pointer moves past a block
on its ``last`` update. The first committed branch of a block is its terminating branch.

================= ==========================================================
field             meaning
================= ==========================================================
block_id          block of the committed instruction
last              final update of this block
branch_valid      a control transfer committed
branch_pc         its PC
branch_type       its type (br_type_e, with the link-register hints)
branch_compressed it is a 16-bit instruction
taken             its outcome
target            its target (taken or not, for a direct branch)
================= ==========================================================

A commit update before init-done, or for a block outside [commit, tail), is a protocol
error caught by an assertion. The last update of a block may only come once fetch has
moved past it, that is for a block in [commit, fetch), which holds for any back end
because the block's last instruction has then been delivered.

Commit updates train the predictors at each block's terminating branch. A conditional
branch moves its gshare counter (sav_tage in the TAGE build, see TAGE build). The BTB entry
is written when the block missed in the BTB
or when its entry differs from the committed branch in length, type or target (the target
of a return is not compared, because it comes from the RAS). A block that a kept redirect
named is written whatever its FTQ entry shows, because the redirect rewrote the entry's
next PC and taken flag. The IFU marks every block ID that a kept redirect names and clears
the mark on the block's last commit update or on a redirect that drops that block, so the
rule also holds when kept redirects of younger blocks come before that last update. A block
dropped by a redirect of an older block keeps its mark. The next block with that ID may
then write its terminating branch to the BTB although its entry matched, which is
redundant but never wrong.

Decode packets
--------------

Packets use valid and ready. A valid packet holds its payload stable until it is taken.

=============== ========================================================================
field           meaning
=============== ========================================================================
pc              PC of parcel 0, the 48-bit VA sign-extended to 64 bits
parcels         16 parcels, parcel i at pc + 2i
parcel_valid    valid parcels, always a prefix
inst_start      parcel i starts an instruction
inst_32         parcel i starts a 32-bit instruction (bits [1:0] = 2'b11)
branch_class    br_type_e of the instruction starting at parcel i, BR_NONE elsewhere
block_id        block of parcel 0
split_valid     the fall-through successor (block_id + 1) starts in this packet
split_index     parcel at which it starts
pred_taken      the packet's last instruction ends a block predicted taken
pred_target     the predicted target, sign-extended
page_fault      fault packet: translation page fault
access_fault    fault packet: translation access fault or bus error
upper_half      the fault hit only the second half of a straddling instruction
=============== ========================================================================

Packets carry whole instructions only. A 32-bit instruction whose halves lie in two
chunks, across a 32-byte, 64-byte or page boundary, is delivered whole. A packet never
holds a taken discontinuity, so nothing follows a predicted-taken branch in its packet.
It may hold the end of one block and the start of its fall-through successor, so
sequential code is delivered at 32 bytes per cycle across block boundaries. inst_start,
inst_32 and branch_class of parcels past parcel_valid are free.

With the lines in the L1-I and decode ready, fetch takes one fall-through block per cycle
while the FTQ has a free entry and no waiting probe takes the tag read (see Prefetch probes
and the prefetch buffer). That is the rate at which the BPU predicts them, and fetch
requests at most one chunk per cycle. A block therefore takes one cycle, or one cycle per
chunk that it does not share with its predecessor when it needs more than one. A packet
holds at most two blocks, so blocks shorter than 16 bytes never fill a packet. Such code is
delivered at one block per cycle, for example 8 bytes per cycle for blocks of 8 bytes.

Two limits lower that rate:

- A block holds its FTQ entry from its push to its last commit update, about 9 cycles with a
  back end that commits each block as soon as it is delivered (9.01 cycles, from 8.90
  entries in use at 0.988 blocks per cycle in ``test-target-block-rate``). The default FTQ
  of 32 entries covers that round trip, but an FTQ of 8 entries does not, and the same loop
  runs at 0.79 blocks per cycle in the smallest build, with the FTQ full in 11% of the
  cycles (the INFO line of ``test-target-block-rate``).
- A probe that has waited 8 tag reads takes the lookup slot from fetch for one cycle, at
  most one tag read in 9, so a warm loop whose lines the prefetch engine keeps probing loses
  up to one fetch request in 9.

The branch class is decoded from the opcode and the link-register hints. A reserved
funct3 under the branch opcode is classed as a conditional branch, and a jalr with a
nonzero funct3 is classed BR_NONE, so decode must not rely on the class of an illegal
instruction.

A fault packet has no valid parcels. Its pc is the PC of the instruction that could not be
fetched, and the back end takes the fault on that instruction. ``upper_half`` is set when
the instruction's first parcel was fetched and its second parcel lies in the page or line
that faulted. After a fault packet the IFU
delivers nothing until the next redirect.

Fetch checks each predicted block end against instruction boundaries. When a block ends
inside an instruction (a stale or aliased BTB entry, for example after code was rewritten),
fetch delivers the whole instructions before that point, ends the block there and
re-predicts from the cut instruction with the stale entry removed, so the instruction is
delivered intact in the next block. Nothing of this is visible at the ports except that
the block ends early. A block that ends at a whole instruction that is not a branch is
delivered as predicted, and the back end treats it as a misprediction.

Prediction tables
-----------------

What the IFU predicts depends on which block starts share a BTB entry, so the table hashes
are part of the specification. With S = log2 of the number of BTB sets (10 at the default
size, 8 at 1,024 entries):

- the set index is start[S:1] XOR start[2S:S+1];
- the 6-bit partial tag is the XOR of start[47:S+1] taken six bits at a time from bit S+1;
- the gshare counter index is start[14:1] XOR the 14-bit history, whose row is index[13:5];
- the far-target index is the XOR of VA[47:12] taken eight bits at a time.

Two starts with the same set index and tag share an entry, and the back end corrects the
mispredictions that follow. A lookup that misses takes an invalid way of its set if there
is one and the tree-PLRU way otherwise, and only an accepted hit changes the PLRU order.

TAGE build
----------

With ``UseTage`` set, sav_tage (``doc/tage.rst``) takes the place of the gshare table.
Nothing changes at the ports of ``sav_top`` but the predictions themselves and the time of
init-done. sav_tage runs with IdCount equal to FtqDepth and numbers each prediction with the
FTQ slot that its block takes, so its ID is the block ID modulo FtqDepth. The FTQ does not
keep the gshare history and row in this build, because sav_tage keeps a record per ID. The
BPU drives sav_tage as follows:

- Predict: every BTB lookup of B0 is a sav_tage predict of the same block start. A lookup
  waits for sav_tage's predict ready as it waits for the BTB's lookup ready. When B0 takes
  the fall-through of B1, sav_tage takes it from the BTB on its late PC port
  (``btb_bpu_fall_through`` at 1.75 ns), and B1's live flag selects it, so the BTB's late
  answer does not pass through the B0 select on its way to the sav_tage tables.
- Direction: B2 takes sav_tage's P2 direction for a conditional branch, whether the BTB or
  a walk found it. P2 is held while B2 stalls on a full FTQ or a walk.
- Accept: every FTQ push keeps its prediction.
- Push: when a B1 block that hits a conditional in the BTB moves to B2, the BPU pushes
  not-taken in that cycle, which is the cycle in which B0 predicts the fall-through. When B2
  pushes a walked block that ends in a conditional into the FTQ, it pushes the predicted
  direction in that cycle. The path bit is bit 2 of the address after the branch.
- Flip: when B2 pushes a block whose BTB conditional is predicted taken, it flips that
  block's own bit in the cycle in which B0 predicts the target. So the rate of one block
  every second cycle after a taken branch holds.
- Restore: a redirect, or a resteer without one, restores the block R that it names. R is
  kept when the redirect or resteer keeps it. A kept mispredict of a conditional pushes the
  resolved direction. A flush that names the block in B2, not yet in the FTQ, keeps that
  block's prediction in the same cycle and restores it as dropped, when the FTQ has room at
  the start of the cycle. When the FTQ is full, the block in B2 has the ID of the oldest
  block, which stays live in sav_tage to the end of its commit cycle, so its prediction
  cannot be kept. The flush then accepts nothing and restores the block before the FTQ tail
  as kept. A restore returns to the history of that block's P0 cycle, which does not hold
  the block's own bit, so when the block ends in a conditional the restore pushes that bit
  again as sav_tage last took it (the direction after any flip, or the resolved direction of
  a kept mispredict) with its path bit. Both cases leave the history ending with the bit of
  the block before the tail. The BPU keeps that bit in a register, which every FTQ push and
  every kept flush writes. With room in the FTQ the ID of the block in B2 is free even when
  B2 waits for a walk, because a commit frees its ID in its own cycle. A flush that names
  the FTQ tail with B2 empty restores nothing, because no younger block has pushed. An
  exception or interrupt carries no branch outcome, so the bits of the blocks before R stay
  as predicted. The back end must redirect a mispredicted branch before a later instruction
  takes an exception or interrupt.
- Update: every commit update with ``last`` set updates sav_tage in its own cycle with the
  block's ID. It trains only when the block's terminating branch is conditional, with that
  branch's outcome, and otherwise only retires the ID. The slot can be predicted again in
  the next cycle.

The sav_tage sweep takes 128 cycles and ends well before the BTB sweep, so init-done comes
at E(3 + BtbEntries / 4) in this build.

Translation
-----------

A request carries the VPN and its kind. Demand requests come from fetch and from the walk,
prefetch requests from the prefetch engine, which never walks page tables. When no request
waits at the port, the arbiter offers the request of fetch, then walk, then prefetch, and
keeps it there until the MMU takes it. A request that its client has dropped after a resteer
is still sent, and its answer is discarded. The MMU answers every accepted request exactly
once and in order, and in a later cycle than the one in which it accepts it. XLATE_MISS is
returned only to a prefetch request. A demand request returns XLATE_OK, XLATE_PAGE_FAULT or
XLATE_ACCESS_FAULT. At most four requests are outstanding.

A request that has not been accepted is held stable, except that it may be withdrawn in
the cycle after a redirect. The IFU withdraws a request that the MMU has not taken by the
end of a redirect cycle. A response to a request made before the latest redirect is
discarded. This holds for a
request accepted in the cycle of the redirect itself.

Prefetch engine
---------------

The prefetch engine reads FTQ blocks at the prefetch pointer, lists the lines that each
block touches and probes the L1-I with them in order, one probe per cycle. A line equal to
the last line listed is passed over. Each new page is translated with a prefetch request,
and a hit is also recorded in the FTQ entry for fetch. A probe that misses the array, the
prefetch buffer and the MSHRs allocates a prefetch MSHR, whose line goes to the prefetch
buffer. During a walk the engine lists the throttled lines instead.

The throttled lines of a walk from start S are the lines that follow S's line, L(S)+1 to
L(S)+N for THROTTLE.DEPTH N, listed in order with one probe each and continuing into the
next page. The list ends once N lines are listed, or when a redirect, a resteer or the
prefetch enable going low ends it, and nothing more is listed until the next walk. A depth
of 0 lists nothing. The depth is read again as each line is loaded into the probe register,
so a lower depth written during the walk also ends the list, and a line still queued when
the walk ends is not probed. Neither of these is counted as dropped. The page of the
throttled lines is translated with a prefetch request like any other, and a line equal to
the last line listed is not passed over. Each throttled probe names the block after the one
that the walk pushes, that is the FTQ tail plus one while the walk runs, because a line past
the walked block is read by a later block. A line of the walked block loses its mark when
fetch reads it.

The probe port uses valid and ready. A probe carries its line, the ID of the block that
listed it and a fresh mark, which is set while fetch has not left that block, as the L1-I's
read pointer tells (see Prefetch probes and the prefetch buffer). An offered probe is held
with its line and block unchanged until the L1-I takes it, and its fresh mark falls while it
waits if fetch leaves the block. The L1-I never drops a probe for a lost
slot. It lowers ready whenever it cannot keep a new probe, for example while a snoop holds
the tag read or the MSHR allocation port is taken. No new probe is offered while the L1-I
reports the prefetch buffer full.

A prefetch is dropped, and counted in the dropped-prefetch counter, in these cases:

- an offered probe is withdrawn by a redirect, a resteer or the prefetch enable going low,
  which counts one;
- a prefetch translation misses or faults while prefetch is enabled, or in the cycle in
  which the enable goes low, which drops the lines of that page for that block and counts
  one for the translation, however many lines the block has on the page.

Nothing else removes a probe, so back-pressure from the L1-I only delays prefetch.

Pointer return
^^^^^^^^^^^^^^

The engine is ahead of fetch when at least four probes were taken since the last redirect,
resteer or return, and the fourth most recent belongs to a block at least two blocks after
the block at the fetch pointer. The three later probes are left out because they may still
wait in the L1-I lookup pipeline or retry queue, where a fetch lookup does not find them,
and the margin of two blocks covers fetch reading the block after its own. When a fetch
lookup misses every holder and allocates a demand MSHR (a demand miss) while the engine is
ahead, the line was passed by prefetch and has been lost, so the scan returns to fetch:

- in the cycle of the demand miss the engine asks the FTQ to return, and the prefetch
  pointer takes the fetch pointer's next value (it is left in place when it was not ahead);
- the engine lists the block at that pointer from the first line that fetch has not yet
  requested, because a prefetched line that fetch has passed would stay unread in the
  prefetch buffer. A block that fetch has not touched, such as the block after the one whose
  last chunk fetch requested before the demand miss was reported, is listed whole, and a
  block whose lines fetch has all requested is passed over;
- the engine's listing restarts as after a redirect: queued lines, the last line listed,
  the page translation, the remembered pages of the next section and the ahead state are
  cleared;
- the probe already offered stays offered until taken, translations in flight still write
  their FTQ records, and MSHRs already allocated complete normally.

A demand miss while the engine is not ahead leaves the scan alone. In cold code after a
redirect, fetch misses on lines that prefetch has not reached, and a return would only make
the engine list again the lines it has just probed. After a return, the engine is ahead
again only after four probes of blocks at least two past the fetch block, so each return
lists again at most the lines between fetch and the last probe taken. No return is made
with prefetch switched off.

A demand miss reported in the cycle of a redirect or resteer makes no return. The prefetch
pointer goes where the redirect or resteer sends the other pointers, and the engine lists
the block there, because nothing is passed over after a redirect or resteer. The return of
a re-scan (see below) and the return of a demand miss can fall in one cycle. They make one
return, the prefetch pointer takes the fetch pointer's next value, and the block there is
listed as in a re-scan, because its lines on the remembered page were dropped.

Pages dropped by the ITLB
^^^^^^^^^^^^^^^^^^^^^^^^^

The engine never walks page tables. A prefetch translation that returns XLATE_MISS drops
the lines of its page for that block, and the engine remembers the page with the block
whose translation missed. When a demand translation from fetch or the walk returns XLATE_OK
for a remembered page, the scan returns to fetch as above, one cycle after the answer, and
the remembered pages are cleared. This return lists the fetch block too, because its lines
on the page were dropped. The demand answer becomes the engine's page translation, so the
lines of that page still ahead of fetch are probed without another translation request.

The list has two places and is cleared by every redirect, resteer and return. A miss on a
page already remembered changes nothing, and a miss that finds both places taken is not
remembered. Fetch reaches the oldest page first, and the return of its demand translation
lists every later block again, so the later pages miss and are remembered once more. At the
end of a sequential loop, for example, the last page, a short page that holds the loop
branch and the page of the loop head can all miss before fetch translates the first of
them. An answer to a request whose block a return or the prefetch enable going low has
already removed from the queue drops nothing, and its page is not remembered.

Fetch does not translate every remembered page. It can enter a page with a PPN that the
engine recorded before the page left the ITLB and stay on that page through the blocks
whose translations missed. A remembered page is therefore released in the cycle after the
fetch pointer moves past its block, that is once the block ID minus the fetch pointer,
modulo 2D, is D or more (D is the FTQ depth). No page holds a place longer than that. Fetch
moves past a block only after requesting its last chunk, which needs the page's
translation, so a demand answer for a page that fetch does translate always comes before
the release.

A release that leaves no page remembered, after a miss found the list full since the last
redirect, resteer or return, makes the scan return to fetch in the next cycle in which no
walk runs and prefetch is enabled. A return during a walk would drop the walk's queued
throttled lines, so it waits. The return lists the fetch block from its first line not
requested, as after a demand miss, and the pages that missed while the list was full miss
again and are remembered. A release that leaves a page remembered makes no return, because
the demand translation of that page will. A release return in the cycle of another return
makes one return, and with the return of a re-scan the block at fetch is listed as in a
re-scan.

The engine also keeps the page and PPN of the latest demand answer that hit. A prefetch
translation that misses on that page takes its PPN instead of being dropped, which covers a
prefetch request that the MMU answered before the demand translation of its page was
complete. Both are cleared by a redirect or resteer. Fetch translates a page once when it
enters it, so the returns of a re-scan are bounded by the demand translations, and the
returns after a release by the blocks that fetch moves past.

ACE read channel
----------------

Every miss is a ReadClean of one line with these fields.

===================== ==========================================
field                 value
===================== ==========================================
ARID                  MSHR index
ARADDR                line PA plus the requested chunk (PA[5])
ARLEN                 1 (two beats)
ARSIZE                5 (32 bytes)
ARBURST               WRAP, starting at the requested chunk
ARSNOOP               ReadClean (4'b0010)
ARDOMAIN              inner shareable (2'b01)
ARCACHE               4'b1111
ARPROT                instruction, 3'b100
ARLOCK, ARQOS, ARBAR  zero
===================== ==========================================

ARs leave in the order of their MSHR allocations, the first in the cycle after its
allocation unless ARREADY holds it back. At most one AR per
line PA is outstanding, and a new AR for a line, or a reuse of an ARID, follows the
RACK of the previous read. Beats of different IDs may interleave, and RREADY stays high
because every MSHR has room for its whole line. RACK is asserted for one cycle, one cycle
after each RLAST handshake.

The turnaround of an MSHR is measured at the ports, from the AR handshake of its read to
the AR handshake of the next read with the same ARID. Let the last beat come L cycles after
the AR handshake, ARREADY be high, and no snoop, fetch or walk take the tag port. An MSHR
whose line goes to the prefetch buffer, or to the array in a cycle in which no lookup reads
the data macros, then retires two cycles after its last beat and is free in the next
cycle. A probe waiting for an MSHR, at the probe port or in the retry queue, is looked up
in that cycle and allocates in the next, and its AR handshake follows, so the turnaround is
L + 5 cycles (53 with the LLC at 48 cycles).

By Little's law, MshrCount lines per turnaround bound the rate at which lines arrive. 24
lines of 64 bytes every 53 cycles are 28.98 bytes per cycle, which is the ceiling of
sequential delivery with the LLC at 48 cycles, against a target of 28. The target allows a
turnaround of 54 cycles, so it holds only while a streaming MSHR retires within three
cycles of its last beat. The 40-cycle retirement bound is the limit under any traffic and
guards progress, not the rate. An MSHR that used all of it would turn around in L + 43
cycles (91 at 48), which on every MSHR would give 16.9 bytes per cycle.

An R beat with RRESP[1:0] of SLVERR or DECERR, or with PassDirty (RRESP[2]) set on the
ReadClean, marks the line as errored. An errored line is never installed, a waiting fetch
gets an access-fault packet, and PassDirty also sets the sticky protocol-error status bit.

Snoops
------

The AC channel accepts at most one snoop every 4 cycles, so lookups keep at least three of
every four tag-read cycles. CRVALID is asserted within 12 cycles of the AC handshake, under
any traffic. ACREADY is dropped whenever the snoop could not be answered in that time.

Back-to-back snoops are accepted at a fixed rate. ACREADY is high in every cycle that comes
4 or more cycles after the last AC handshake and after the CR handshake of that snoop,
whatever the fetch, probe, walk and fill traffic, because a snoop takes the tag read ahead
of every other lookup. ACREADY is low only in the 3 cycles after an AC handshake and while
an answer waits for CRREADY, up to and including the cycle of its CR handshake, because the
block holds one snoop at a time and a second one taken behind a stalled answer could miss
its 12-cycle bound. CRVALID comes 3 cycles after
the AC handshake, so with CRREADY high a snoop offered in every cycle is accepted in every
fourth cycle.

.. list-table::
   :header-rows: 1

   * - ACSNOOP
     - action
     - CRRESP
   * - ReadUnique, CleanInvalid, MakeInvalid
     - clear the valid bit or PB entry, poison the MSHR
     - all zero
   * - ReadOnce, ReadClean, ReadNotSharedDirty, ReadShared, CleanShared
     - none
     - IsShared (bit 3) if the line is held
   * - DVM Complete, DVM Message and others
     - none
     - all zero

A line is held when it is valid in the array or in the prefetch buffer, in an MSHR that is
not poisoned (whatever its beat count), or moving between them in that cycle. CRRESP never sets DataTransfer, PassDirty, Error or WasUnique, and CDVALID
is never asserted.

Prefetch probes and the prefetch buffer
---------------------------------------

The prefetch engine sends the L1-I one probe per line on a valid and ready port. A probe is
accepted in a cycle with valid and ready, and ready does not depend on a redirect in that
cycle. The L1-I keeps every probe it accepts: the probe ends as a hit (array, prefetch
buffer, an MSHR that is not poisoned, or a line in motion) or allocates a prefetch MSHR,
and a probe that cannot allocate waits in a retry queue of two entries. Ready is low
whenever the L1-I could not keep a new probe: while the retry queue holds a probe, while a
snoop, fetch or walk reads the tags, while no MSHR is free, and while a fetch or walk waits
for an MSHR. The prefetch engine then holds its probe.

The retry queue works as follows:

- A probe joins it in the cycle after its lookup when no holder had its line and it could
  not allocate, because no MSHR was free, a fetch or walk lookup allocated in that cycle,
  or a fetch or walk waits for an MSHR. A probe whose line is in a poisoned MSHR joins it
  as well.
- An entry holds the line only. The oldest entry is looked up again in the first cycle in
  which no snoop, fetch or walk reads the tags and a prefetch could allocate, and it is
  handled as a new probe, so it may hit, allocate or join the queue again.
- A line that arrived by another route while the probe waited (a fetch or walk miss, or an
  earlier probe) ends the retried probe as a hit, so the line is read once.
- Only a redirect, fence.i included, removes a waiting probe. It empties the queue and
  drops a probe that would join it in that cycle, at most two probes, and each adds one to
  the prefetches-dropped counter. A retry that issues in the cycle of the redirect is not
  dropped.
- A fetch resteer, the prefetch enable going low, the prefetch buffer filling and a snoop of
  the line leave a waiting probe in place. A probe holds no data, and its later lookup sees
  the line as it is then. After a resteer the probe counts as one of the old path (see the
  unread marks below).

Probes take the tag read after snoops, fetch and walks, but a loop whose lines sit in the
array, which reads the tags in every cycle, does not hold them back. The waiting probe (the
oldest retry entry, or else the probe at the port) counts the cycles in which a prefetch
could allocate (an MSHR is free and no fetch or walk waits for one) and a fetch, a fetch
replay or a walk read the tags instead. After 8 such cycles the probe goes ahead of them. In
each cycle in which a prefetch could allocate, no fetch, replay or walk issues into the
lookup, until the probe has been looked up. Fetch requests wait in the L1-I's request
register meanwhile. Snoops keep their priority. The count restarts
when a probe is looked up and on a redirect or resteer. Under any fetch traffic, a probe at
the port with an empty retry queue is therefore accepted within 9 cycles in which a prefetch
could allocate and no snoop reads the tags, counting the cycle in which it is first offered,
and fetch loses at most one tag read in 9 while probes wait.

A probe accepted in the cycle of a redirect is kept, like a retry issued in that cycle. It
is looked up in the next cycle, its line is read if no holder has it, and it counts as
issued and not as dropped. A probe offered in that cycle and not accepted is withdrawn by
the engine and counted as dropped.

A probe that finds its line in a poisoned MSHR waits, because that MSHR will never install
the line. It joins the retry queue as a probe that could not allocate, and once the
poisoned MSHR has retired the probe misses and allocates a new prefetch MSHR, whose read
follows the RACK of the poisoned one. Nothing is counted for it beyond the issued probe. A
probe that finds its line in an MSHR that got an error response but is not poisoned ends
there as an MSHR hit. The line is not installed, fetch meets the error on its own miss, and
the probe is not counted as dropped.

``icache_pfe_pb_full_o`` is high when every prefetch buffer slot holds an unread line, that
is a line that fetch may still read and has not read. It is registered, so it follows the
buffer by one cycle. While it is high the prefetch engine presents no new probe. A line is
unread while it was brought by a prefetch of the present path, which starts at the last
redirect or resteer, for a block that fetch has not left.

Fetch leaves block B once the L1-I has looked up fetch's last request for B. The fetch
pointer is not the measure, because it moves past B in the cycle in which fetch sends B's
last chunk request, and the request can then wait in the L1-I's request register for
several cycles. The L1-I keeps a read pointer in a flop, which it also sends to the prefetch
engine (``icache_pfe_read_id_o``):

- A fetch request takes as its block the fetch pointer of the cycle in which the L1-I
  accepts it, because fetch requests only the block at the fetch pointer.
- The read pointer takes the block of the oldest fetch request in the request register or
  in the second stage of the lookup, or the fetch pointer when there is none. A replay of a
  blocked fetch request is left out, because its line was in no holder at its first lookup
  and no prefetch can allocate while it waits.
- It moves at most D - 2 blocks in a cycle for an FTQ of depth D. Only a run of blocks that
  lie in a chunk already requested asks for a longer step, which the pointer then takes over
  more than one cycle.
- A redirect or resteer, which clears the marks, sets it to the fetch pointer, with no limit
  on the step in that cycle and the next.

Block B is left once B minus the read pointer, modulo 2D, is above D + 1. A marked block is
at most D + 1 blocks ahead of the read pointer (the block after a walk that waits behind a
full FTQ), and a block that the pointer passes is 1 to D - 2 behind it, so the L1-I needs
an FTQ of at least 4 entries. The rules are:

- Each prefetch MSHR, retry entry and buffer slot keeps the block of the probe that marked
  it. In the cycle after the read pointer first points past that block, no holder keeps the
  mark. A line in the buffer loses it, and a line whose block fetch left while its MSHR was
  in flight enters the buffer without it.
- A redirect or resteer clears the unread marks of the buffer.
- A prefetch MSHR allocated for a probe accepted before the redirect or resteer or in its
  cycle, including a retry entry that waited through a resteer, or for a probe whose block
  fetch has left, brings its line into the buffer without an unread mark.
- A probe of the present path for a block that fetch has not left, which finds its line in
  a prefetch MSHR or in the buffer before fetch has read it, marks it unread with its own
  block. A line already marked for a later block, one farther ahead of the read pointer,
  keeps that block, because fetch reads it after the probe's block.
- A fetch read clears the mark.

The flag is therefore low from the second cycle after a redirect or resteer, and from the
second cycle after the read pointer first points past the block of an unread line. It
rises again only when PbLines lines wait unread for blocks that fetch has not left. The
throttled lines of a walk name the block after the walked one (see Prefetch engine), so a
line past a walked block that ends in a taken branch, for example, stops holding the flag
once fetch leaves the block after it, and a throttled line that a later block touches is
probed again for that block and marked again.

Only a line that prefetch alone brought retires toward the buffer. A line that a fetch or a
walk lookup missed or joined goes to the array, because fetch reads it next (a walk reads
the lines of the block that it pushes). A line that fetch has read waits in its slot until
its promotion moves it to the array, and no other holder has it in the meantime. A line that
retires toward the buffer while every slot holds an unread line or a line waiting for
promotion is installed in the array instead (tree-PLRU victim, whole line in one operation,
as a demand retirement), so neither is evicted by a later line. A line for the buffer
otherwise takes a free slot, or else the oldest slot that holds neither (a line of an older
path or a line of a block that fetch has left), so those lines are replaced first. A slot that any
lookup compares equal in the cycle of the retirement counts as waiting for promotion,
because a fetch hit in that cycle promotes it. The other lookups keep it only for that
cycle, and the room decision does not wait for the lookup's outcome. A slot that took a line
in the cycle before the retirement counts as waiting for promotion as well, because the room
decision is made from registers of the cycle before.

We first counted prefetch MSHRs in flight against the buffer as well, so that no line
could overrun it. That caps the prefetches in flight at PbLines, and by Little's law 16
lines of 64 bytes per MSHR turnaround of 53 cycles (see the ACE read channel) give 19.3
bytes per cycle, below the sequential target of 28. ``test-target-sequential`` measured
22.0 bytes per cycle with that rule, above the cap because demand misses used the other
MSHRs. The rule above lets every MSHR carry a prefetch (24 lines per turnaround, 28.98
bytes per cycle) and keeps unread lines safe by sending the excess to the array.

``icache_pfe_demand_miss_o`` is high for one cycle, the cycle after a fetch lookup missed
the array, the prefetch buffer and every MSHR and allocated a demand MSHR (the lookup that
the demand-miss counter counts). It stays low when a redirect came in the cycle of that
lookup.

The prefetch buffer data (PbLines lines of 64 bytes) and the MSHR line buffers (MshrCount
lines) sit behind the wrapper ``sav_ram_2r1w``, which has one write port and two read
ports that return a line in the cycle of their index. We keep both in flops, above the
4,096-bit size at which the other RAM wrappers move to ASAP7 macros, for these reasons:

- Each needs two reads in one cycle, the lookup's (a fetch or walk hit in the second
  stage) and the line leaving for the array or the buffer, beside a write in the same
  cycle (a retiring line or an R beat). fakeram7_64x256 has one port and
  fakeregfile_64x64 one read port.
- The lookup's read follows its own compare in the same cycle. A macro would add a read
  cycle to every buffer hit and every merge, and a sequential stream is delivered almost
  entirely through merges (``test-target-sequential`` counts 9,100 merges and no demand
  miss in its window), so the added cycle would fall on the path that sets the delivery
  target.
- A whole line leaves in one operation, and fakeregfile_64x64 is 64 bits wide, so a line
  read would take eight macros for at most 24 rows each.

Requests that meet
------------------

=================================================== =========================================================
case                                                outcome
=================================================== =========================================================
invalidating snoop and a fill of the same line      the MSHR is poisoned; its data goes once to the
                                                    requesters waiting at the time and is never installed
invalidating snoop and a lookup of the same line    order free until the CR handshake; no lookup issued after
                                                    the CR handshake hits the line
invalidating snoop and an install of the same line  the line ends invalid; the install is seen by the snoop
                                                    as a line in motion
new request for a line held by a poisoned MSHR      waits until the MSHR retires, then misses; a probe
                                                    waits in the retry queue
probe accepted in the cycle of a redirect           kept; looked up, counted as issued, not dropped
retried probe and a line arriving by another route  the probe ends as a hit; the line is read once
demand-miss return and a redirect or resteer        the redirect or resteer wins; no return is made
demand-miss return and re-scan return in a cycle    one return; the block at the fetch pointer's next
                                                    value is listed
fence.i and misses in flight                        every MSHR is poisoned; none installs
two lookups (fetch, walk, prefetch) of one line     one MSHR, one AR; later lookups merge
redirect and FTQ push in one cycle                  the redirect wins; the push is dropped
redirect and fetch resteer in one cycle             the redirect wins; every receiver drops the resteer
redirect and commit update in one cycle             both take effect; the commit is older
BTB writes to one set                               one write queue, each write carries its way; a start is
                                                    never written into two ways, and the later write of one
                                                    start wins; the order of writes to different starts is free
commit training and prediction of one gshare row    prediction is never stalled; a training write lost to a
                                                    later write of the same row is accepted
translation answer after a redirect                 discarded
invalidating snoop and an install or promotion of   the line is not installed and ends invalid
the same line in the cycle of the snoop's action
fence.i and an install or promotion in one cycle    the line is not installed
fetch hit on a way or PB slot that an install or    the hit still returns 3 cycles after its lookup with
promotion wants in the same cycle                   the line it hit; the install waits a cycle
merge in the cycle of a line's last beat            served from the arriving beat
snoop of a line between the first R beat of its     not allowed: the interconnect must not do this
read and the RACK
ReadClean issued between the AC and CR handshakes   the interconnect orders it after the write that caused
of an invalidating snoop to the same line           the snoop, so its data is the new data
=================================================== =========================================================

APB registers
-------------

APB transfers complete in their first access-phase cycle (PREADY high). An access to an
undefined address, or a write to a read-only register, completes with PSLVERR and reads
zero. The register map is given in the register table below and in the C header
``include/sav_ifu_regs.h``.

Registers are 32 bits wide at word-aligned offsets of PADDR[11:0]. The counters k = 0 to 16
take 0x100 to 0x187, so CNT_16_LO is at 0x180 and CNT_16_HI at 0x184. Every offset that the
table does not define, 0x188 and above included, is undefined.

============= ========= ====== =========== ==========================================================
offset        name      access reset       fields
============= ========= ====== =========== ==========================================================
0x000         ID        RO     0x5341_0100 [31:16] part 0x5341, [15:8] major 1, [7:0] minor 0
0x004         CTRL      RW     0x0000_0001 [0] PREFETCH_EN; [1] CNT_CLEAR, writing 1 clears every
                                           counter, reads 0
0x008         THROTTLE  RW     0x0000_0004 [3:0] DEPTH, 0 to 8; a written word above 8,
                                           whatever its reserved bits, stores 8
0x00C         STATUS    RW1C   0x0000_0000 [0] PASS_DIRTY, sticky protocol-error bit
0x100 + 8k    CNT_k_LO  RO     0           counter k, bits [31:0]; the read copies bits [63:32]
                                           into the shared shadow
0x104 + 8k    CNT_k_HI  RO     0           the shadow taken by the last LO read
============= ========= ====== =========== ==========================================================

=== =============================== === ===================================
k   counter                         k   counter
=== =============================== === ===================================
0   cycles                          9   walks
1   bytes delivered                 10  walk installs
2   demand misses                   11  prefetch FIFO hits
3   prefetch-buffer hits            12  snoops
4   MSHR merges                     13  snoop invalidations
5   prefetches issued               14  redirects
6   prefetches dropped              15  dropped training writes
7   BTB lookups                     16  committed BTB misses
8   BTB misses
=== =============================== === ===================================

The bytes-delivered counter counts two bytes per valid parcel of every packet that decode
takes. The snoop-invalidation counter counts invalidating snoops, whether or not the line is
held. The redirect counter counts back-end redirects (fetch resteers are not counted). The
prefetches-issued counter counts prefetch probes that the L1-I accepts, whether or not they
then hit. The dropped counter counts requests, not lines. A probe is one line and counts
one, whether the engine withdraws it or a redirect drops it in the L1-I. A prefetch
translation answered with a miss or a fault while prefetch is enabled counts one, however
many lines the block has on that page, and it counts also when a pointer return has
already removed the block's lines, because the return lists them again. A failed answer in
the cycle in which the enable goes low counts as well, because the engine drops its lines
with the queue in that cycle. Up to four prefetches are dropped in one cycle (two probes in
the L1-I, and a withdrawn probe and a translation answer in the engine), and every one is
counted, so the counter can advance by 4 in one cycle. The prefetch-buffer hit counter
counts the first fetch hit on each line that a prefetch brought into the buffer, and the
merge counter counts demand lookups that join a prefetch MSHR. A prefetched line that went
to the array because the buffer had no room keeps a mark until its first fetch hit, and the
prefetch-buffer hit counter counts that hit, so each prefetched line that fetch reads counts
once. Lines that walks brought are not counted. The prefetch coverage figure is the share
of the correct-path fetch accesses that are demand misses with prefetch off which, in a run
of the same program with prefetch on, are counted here as prefetch-buffer hits or as merges
into a prefetch MSHR. The walk-install counter counts BTB installs and FIFO promotions when
they are written.

The BTB-miss counter (8) counts every block that the BPU pushes with the BTB-miss flag,
including blocks that a redirect later drops. The committed-BTB-miss counter (16) counts
only the flagged blocks that retire, once each, through the committed-BTB-miss event of the
FTQ (see FTQ entries). Blocks that were already in the FTQ at a clear can still be counted
by it after the clear.

A 64-bit counter is read without tearing by reading its LO word and then its HI word. The
shadow is shared, so another LO read in between replaces it. Counters count events one
cycle after they happen, except BTB installs, dropped trainings and committed BTB misses,
which the sending unit registers and which are counted two cycles after they happen. The BTB
registers each write at its port, so a training write is dropped in the cycle after the BPU
issues it, when it reaches the write queue. A committed BTB miss happens in the cycle of the
block's last commit update, so for an update in cycle C the counter holds the new value from
cycle C+3 on, and a LO read returns the counter value of its setup cycle. A write of
CNT_CLEAR restarts every counter from zero, including the cycle counter, and events from
the clearing cycle on are counted (for installs, dropped trainings and committed BTB misses,
from the cycle before it on). So for a clear whose access phase is in cycle A, the last
commit updates of flagged blocks in A-1 and later are counted, and those of A-2 and earlier
are lost. After reset the cycle counter rises at every edge from E3 on, so a LO read whose
setup cycle follows Ek returns k - 2 before any clear. A new PassDirty error in the cycle of
a STATUS clear keeps the bit set. Writes to reserved bits are ignored, and a write to ID or
to a counter gives PSLVERR and changes nothing.

Reset and initialization
------------------------

Reset clears all control state: the FTQ, MSHRs, prefetch-buffer and L1-I valid bits, PLRU
bits, RAS, history, walk state and counters. RAM contents are not reset and nothing relies
on them. Every port is in the one reset domain, and the interconnect and the MMU are reset
with the IFU, so no transaction survives a reset.

``rst_ni`` is synchronized inside the block. Counting rising clock edges from the release
of ``rst_ni`` as E1, E2 and so on, the synchronized reset is released by E2.

================================== ======================================================
output                             first high
================================== ======================================================
ACREADY                            after E3, so the earliest AC handshake is at E4
RREADY                             after E3
PREADY                             after E3 for a transfer whose access phase follows E3
ifu_be_init_done_o                 after edge E(3 + max(BtbEntries / 4, 512)): E1027 at the
                                   default size, E515 with 1,024 BTB entries. In the TAGE
                                   build E(3 + BtbEntries / 4), E259 with 1,024 entries
ARVALID, decode valid, translation never before init-done and the boot redirect
request valid
================================== ======================================================

While ``rst_ni`` is low and until E3, no port accepts or starts a transfer: ARVALID,
ACREADY, CRVALID, decode valid, translation request valid, PREADY and init-done are low.
The boot redirect and any commit update are legal from the first cycle in which init-done
is high.

Errors
------

========================================== =============================================
case                                       action
========================================== =============================================
demand translation page or access fault    fault packet, nothing cached
prefetch translation miss or fault         prefetch dropped and counted
R error response (SLVERR, DECERR)          line not installed; fetch gets an access fault
R with PassDirty on ReadClean              as an error response, and the sticky bit is set
unsupported snoop                          answered with all-zero CRRESP
redirect outside [commit, fetch]           assertion, no recovery
commit out of order                        assertion, no recovery
APB access to an undefined address         PSLVERR, read data zero
========================================== =============================================

Timing between laid-out parts
-----------------------------

Every unit is laid out on its own, and sav_bpu and sav_icache are laid out by their parts.
A signal between two of them leaves a flop of its sender and is valid 0.6 ns after the
clock edge, or enters a flop or a macro pin of its receiver through at most a mux or one
compare and is needed by 2.4 ns. ``syn/constraints.sdc`` gives the time of every port, and
a port that it does not name stops the constraints. A net whose ends have different port
names takes one time at both. Ports that face the back end, decode, the MMU, ACE or APB are
valid at 0.6 ns in and needed by 2.4 ns out, because the partner's constraints hold the wire
to it.

The top-level route between two parts takes 100 ps of every crossing, which carries about
250 um of top-level wire with a repeater every 75 um. The sender must be done 50 ps before
the time of the crossing, and the receiver starts 50 ps after it, so a flop-launched
crossing leaves its sender by 0.55 ns and reaches its receiver at 0.65 ns. The unit reset is
the exception. It leaves a flop of sav_csr by 0.6 ns and reaches the reset pins of every
other part at 1.2 ns, because its top-level buffer tree spans the block. A part with no
flops (sav_icache_move) takes no share, because the parts on either side of it hold the
whole route of a signal that passes through it. Every input of a part is driven by a BUFx4
repeater, and every output drives 4 fF (the stub to the first repeater and its input). The
clock carries a setup uncertainty of 30 ps for jitter and the skew that the top-level tree
leaves between parts. It is taken once on every path, at the flop or macro that ends it, so
an output's time is not reduced by it. Hold takes no uncertainty, because every crossing
holds for 50 ps.

Every time is measured from the clock edge as it reaches the flops and macros of the parts,
not from the clock pin of a part. The top-level clock tree balances the sinks of every part
to one arrival, so a part whose own tree has an insertion delay of 0.4 ns launches its
flops 0.4 ns after its clock pin, and so does the part that captures the signal. Each
part's constraints therefore time its ports from the arrival of its own clock at one of its
flops (SDC ``-reference_pin``). Before clock-tree synthesis the clock carries the part's
insertion delay as an ideal latency, taken from one line per part in
``syn/constraints.sdc``, so placement sees the same budgets as the later stages. After it
the port times follow the propagated arrival at each corner. We do not use a virtual clock
with a fixed latency, because the tree of a part is about half as slow at BC as at WC (80
and 35 ps on sav_icache_snoop), and one latency for both corners would ask every output for
hold padding of half the insertion delay at BC. The line of each part is read from its
routed layout (the mean of the earliest and latest clock arrival at its sinks at WC, in
``6_corners.rpt``), and ``make pnr-check`` fails a layout whose figure is more than 50 ps
from its line. The minimum input delay is 50 ps and the minimum output delay -50 ps after
the same arrival, at every port including those that face the partners outside, so an
input into a flop needs no hold padding beyond the clock skew. ``make pnr-check`` reads the
constraints that a layout ran with and fails unless every input has its driver, every
output its load, every port both delays and every output a minimum delay of -50 ps or less. A
part with no flops (sav_icache_move) has no tree, and its ports are timed from the ideal
clock with no latency.

A macro output that leaves a part with no flop behind it is not a flop output. It is valid
1.0 ns after the arrival (the 218 ps read of the macro and the wire to the edge of the
part), and has a line of its own. The L1-I data read (``arrays_data``) is the only such
port. The BTB's tag and entry reads leave through the hit compare and the way mux and have
their own times below, and the far page leaves a read flop through a 350 ps read mux, so it
is valid at 0.9 ns.

The signals below follow neither half of the rule, because they answer in their cycle. The
time is when the signal is valid at the boundary, so the sender has the time before it and
the receiver the rest of the 3 ns period, each less its 50 ps half of the route.

Between units:

==================================================== ===== ==========================================
signal                                               time  reason
==================================================== ===== ==========================================
FTQ read ports to fetch and the prefetch engine,     0.7   a read mux or gate behind flops, which
the fetch pointer to the L1-I, fetch's place in            the receiver passes on in the same cycle
its block, the demand VPN of the translation
arbiter
the prefetch engine's probe valid                    0.85  a probe flop gated by the CSR enable,
                                                           which crosses at 0.6 ns
translation answers and valids of the arbiter        0.95  the MMU's answer through the arbiter's
                                                           pending-order read and client compare
the arbiter's ready to the walk and the prefetch     1.65  the held and full flops, gated by the
engine                                                     request valids of fetch and the walk
fetch's translation request and kill                1.4   answers to the FTQ read of the same cycle
fetch's FTQ advance                                  1.55  the same, into the FTQ's pointer adds
the prefetch engine's FTQ advance, rewind and        1.6   the same, into the FTQ's pointer adds
translation valid
FTQ repair entry to the BPU                          1.5   an FTQ read at fetch's resteer, which the
                                                           BPU turns into a repair write
BPU push into the FTQ                                2.1   the FTQ's write also moves its tail and
                                                           ready
L1-I events                                          2.6   events of the lookup's second stage, which
                                                           sav_csr registers
==================================================== ===== ==========================================

Between the parts of sav_bpu, where B1 takes the BTB's answer and B0 issues the next
lookup in one cycle, so that a block is predicted every cycle:

==================================================== ===== ==========================================
signal                                               time  reason
==================================================== ===== ==========================================
``bpu_btb_fifo_push_valid``                          0.9   the walk's FIFO valid, from the walk at
                                                           0.6, gated by a B2 flop
``btb_bpu_far_page``                                 0.9   a far-table read flop, then its 350 ps
                                                           read mux
``btb_bpu_hit``                                      1.4   tag compare after the macro read
``btb_bpu_fifo_hit``, ``btb_bpu_entry``              1.6   FIFO compare and the hit way's entry
``bpu_btb_lookup_valid``, ``bpu_btb_accept``         1.7   B0's fire and B1's accept, from the FTQ
                                                           ready and the flush
``bpu_walk_start``, ``bpu_walk_abort``,              1.7   walk handshakes of B1 and the flush
``bpu_walk_result_accept``
``pop``, ``restore`` (to the RAS)                    1.7   B2's return and the flush repair
``btb_bpu_fall_through``                             1.75  an add on the hit entry
``push`` (to the RAS)                                1.8   B2's call, from the BTB answer
``restore_checkpoint`` (to the RAS)                  2.05  the FTQ repair entry, passed to the RAS
                                                           flops through a wide restore mux
==================================================== ===== ==========================================

In the TAGE build, sav_bpu_pred and sav_bpu_train drive sav_tage, which turns each input
into table rows or history in the same cycle:

==================================================== ===== ==========================================
signal                                               time  reason
==================================================== ===== ==========================================
``bpu_tage_result_hold``                             1.1   B2's stall from the FTQ ready
``bpu_tage_restore_id``                              1.2   the flush block ID, then the history
                                                           refold
``bpu_tage_predict_valid``, ``tage_update_id``       1.25  B0's fire and the commit block ID, into
                                                           the table reads
``bpu_tage_predict_late``                           1.25  B1's live flag, which picks the BTB's
                                                           fall-through in sav_tage instead
``bpu_tage_predict_pc``                              1.35  B2's target, whose far page crosses at
                                                           0.9 ns, or the held start
``bpu_tage_restore_valid``                           1.27  the FTQ tail compare, then the table read
                                                           gate
``bpu_tage_result_accept``                           1.35  the FTQ tail compare, then IDs and history
``tage_update_valid``                                1.45  a commit with last set, into the update
                                                           checks
``tage_update_taken``, ``tage_update_train``         1.8   branch outcome and type into the update
``bpu_tage_push_valid``                              1.95  B1's hit type after the FIFO compare,
                                                           then the fold select into the table rows
==================================================== ===== ==========================================

Between the parts of sav_icache, where the lookup's second stage answers a fetch, a probe
or a walk in the cycle of its tag compare, with the PB and MSHR hits of the same line, so
that a line has one holder and its allocation, merge and macro enables are decided
together:

==================================================== ===== ==========================================
signal                                               time  reason
==================================================== ===== ==========================================
compare lines and the data set of the lookup         0.7   a mux of the stage flops and the request
                                                           register
``fetchq_lookup_blocked``                            0.75  an OR of the fetch queue's entry states
``mshr_array``                                       0.6   an OR of an MSHR's demand and walk flags,
                                                           done within a flop output's share
``lookup_fetchq_entry``, ``fill_pb_insert_prefetch`` 1.0   the fetch queue's tail passed back, and an
                                                           MSHR's mark passed on by the line move
MSHR and PB line reads for the fill                  1.2   reads at the fill's picked index through
                                                           the 512-bit line buffer read mux, on to
                                                           the line move
``move_array``                                       0.95  the move's destination, from the picked
                                                           MSHR's flags
``lookup_fetchq_replay_issue``                       1.2   the replay grant of the arbitration
the move's valid and line, the MSHR hit, and the     1.25  the PB and MSHR compares of the second
MSHR and PB hit indexes                                    stage
``pb_lookup_hit``                                    1.28  the PB compare, ORed over the slots
``install_write``                                    1.35  the move into the array
``lookup_mshr_read_index``, ``lookup_pb_read_slot``  1.5   the second stage's hit index, which picks
                                                           the line buffer read
``arrays_way_hit``                                   1.6   tag compare after the macro read and the
                                                           valid select
``lookup_data_read_ways``                            1.9   data macro enables from the way hit
R beat valid, index and chunk                        1.75  a join in the second stage is served from
                                                           the arriving beat
``arrays_set_prefetched``                            1.8   the hit way's mark
``lookup_fetchq_way``                                1.9   the hit way, encoded from the way hit
R beat data and error                                2.0   the lookup passes them on to a late
                                                           requester
MSHR and PB line reads for the lookup                2.08  reads at the second stage's hit index
                                                           through the 512-bit read mux, which the
                                                           lookup passes on to a late requester
``lookup_pb_promote``                                2.05  a fetch's PB hit, from the way hit
``lookup_mshr_join_demand``                          2.1   a fetch joining an MSHR, from the way hit
                                                           and the join compare
``lookup_pb_join``                                   2.2   a fetch joining the MSHR of a line that
                                                           enters the PB, from the way hit and the
                                                           join compare
line data and error to the walk                      2.45  passed on by the lookup, which the walk
                                                           registers
the second stage's fetch queue data, error and       2.55  the second stage's outcome, into the
state, MSHR allocation line and join valid                 receiver's flops
events of the lookup and the snoop port              2.55  counted by sav_csr, which registers them
==================================================== ===== ==========================================

sav_tage laid out on its own times all its ports at the half period, because the front end
that uses it decides its budgets.

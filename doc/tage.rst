sav_tage direction predictor
============================

sav_tage predicts the direction of conditional branches with a TAGE predictor, a
statistical corrector (SC) and a loop predictor, after the TAGE and loop-predictor notes of
the processor notes (section on TAGE-SC-L). It is a block of its own with its top
``sav_tage`` and file list ``rtl/tage.f``, so any front end that predicts in order and
commits in order can use it. In Savona-IFU it can take the place of the gshare table.

Every port is synchronous to ``clk_i`` (333 MHz in the reference flow). ``rst_ni`` is
active low and asynchronous. The block has its own package ``sav_tage_pkg``.

Design
------

The user numbers its predictions with IDs from a circular space of D values (D is
``IdCount``, the FTQ depth in Savona-IFU). A prediction is asked for with an ID and a PC,
and its direction comes back two cycles later. The user keeps it (accept) or drops it. A
kept prediction writes a record under its ID, which holds every index, tag and decision
that the prediction used. At commit the user sends one update per ID, in ID order, with
the resolved direction, and the record tells the update which entries to train. So no
history is needed at commit. An update with its train flag low only retires the ID, for a
block that has no conditional branch to train.

The global history is speculative. The user pushes the assumed direction of each
conditional as it predicts, flips the newest bit when a later stage reverses it, and
restores the history to the point of an ID when that ID's path turns out wrong.

Tables
^^^^^^

====== ===================== ============================ ==============================
table  entries (default)     entry                        storage
====== ===================== ============================ ==============================
base   8,192                 prediction and hysteresis    128 rows of 64 entries
T1-T8  1,024 each            3-bit counter, 2-bit useful, rows of 8 entries (128 bits)
                             tag (16 bits in all)
bias   512                   6-bit counter                64 rows of 8 entries
G1-G4  512 each              6-bit counter                64 rows of 8 entries
loop   32 (8 sets, 4 ways)   see Loop predictor           flops
====== ===================== ============================ ==============================

Every table but the loop table sits on 1R1W macros behind ``sav_ram_1r1w``
(fakeregfile_128x64 for the base and tagged tables, fakeregfile_64x64 for the SC tables).
Tagged tables of 512 entries (64 rows) take two fakeregfile_64x64 side by side, and those of
256 entries (32 rows) three fakeregfile_32x46.
The macros have no write mask, so a write carries a whole row and every training is a
read-modify-write of rows. The per-ID records sit on fakeregfile_32x46 macros at D = 32
and in flops where they take 4,096 bits or less.

A tagged entry is ``{counter[2:0], useful[1:0], tag[10:0]}`` (bits 15 to 0), entry c of a
row at bits 16c+15 to 16c. A base entry is ``{prediction, hysteresis}``, entry c at bits
2c+1 to 2c. An SC counter is a signed 6-bit value c (-32 to 31) that contributes 2c+1 to
the SC sum, counter c of a row at bits 6c+5 to 6c.

History lengths and tag widths:

===== == == == == == == === ===
table T1 T2 T3 T4 T5 T6 T7  T8
===== == == == == == == === ===
L     5  9  16 29 52 93 168 300
tag   9  9  10 10 11 11 11  11
===== == == == == == == === ===

The GEHL tables G1 to G4 use history lengths 6, 12, 24 and 48.

Histories
^^^^^^^^^

The global history is a shift register H of 300 + S bits, newest bit H[0], with S = D + 8.
The path history is a shift register P of 16 + S bits, newest bit P[0]. A push shifts both
up by one and enters the pushed direction at H[0] and the path bit at P[0]. A flip inverts
H[0]. The S extra bits only serve a restore, which shifts back.

A fold of the first L bits of H into W bits is::

    fold(L, W) = XOR over k = 0 .. L-1 of (H[k] << (k mod W))

Each tagged table i keeps three folded registers, ``fold(L_i, N)`` for its index (N =
log2 of its entries), ``fold(L_i, tagwidth_i)`` and ``fold(L_i, tagwidth_i - 1)`` for its
tag, and each GEHL table keeps ``fold(L_g, 9)``. A push of bit b updates a fold F of
length L and width W to ``rotl(F, 1) XOR b XOR (H[L-1] << (L mod W))``, with H[L-1]
taken before the shift. A flip toggles bit 0 of every fold.

A push count C, 8 bits wide and counted modulo 256, rises by one with every push. The
invariant, asserted at every clock edge and proved in ``make formal``, is that every
folded register equals its fold of H.

Indices and tags
^^^^^^^^^^^^^^^^

Let w = PC[47:1] (47 bits) of the predict's PC (see Ports for the late PC) and N =
log2(TaggedEntries). Folds are those in effect for the
prediction (see Pushes, flips and predictions in one cycle). ``pathfold(m, N)`` is the XOR
of P[k] << (k mod N) for k < m.

========== ==================================================================================
quantity   definition
========== ==================================================================================
base index w[12:0], row index[12:6], entry index[5:0]
Ti index   w[N-1:0] XOR w[2N-1:N] XOR fold(L_i, N) XOR pathfold(min(L_i, 16), N), row
           index[N-1:3], entry index[2:0]
Ti tag     w[t-1:0] XOR fold(L_i, t) XOR (fold(L_i, t-1) << 1), t = tag width of Ti
bias index row w[6:1] XOR w[12:7], entry {w[0], TAGE taken, TAGE confident}
Gg index   w[8:0] XOR fold(L_g, 9), row index[8:3], entry index[2:0]
loop set   w[2:0], tag w[12:3]
========== ==================================================================================

A stored tag is compared with the computed tag zero-extended to 11 bits.

Prediction pipeline
^^^^^^^^^^^^^^^^^^^

P0 is the cycle in which a predict is taken (``fe_tage_predict_valid_i`` and
``tage_fe_predict_ready_o`` high and no restore). It forms every index and tag and reads the
base row, the eight tagged rows, the bias row and the four GEHL rows. P1 selects the
entries and forms the direction, which is registered at the end of P1. P2 presents it from
flops.

P1 works as follows, on the rows read in P0:

- Ti hits when its entry's tag equals the Ti tag. The provider p is the largest i that
  hits, or 0 (the base table) when none hits. The alternate a is the largest hitting j < p,
  or 0.
- The provider's direction is counter >= 4 (a tagged provider) or the prediction bit (the
  base). The alternate's direction is formed likewise.
- The provider is new when p > 0, its useful bits are 0 and its counter is 3 or 4. The
  TAGE direction is the alternate's direction when the provider is new and the use-alt
  counter is >= 0, and the provider's direction otherwise.
- TAGE is confident when p > 0 and the provider's counter is 0 or 7.
- The SC sum is the sum of 2c+1 over the four GEHL counters and the bias counter of entry
  {w[0], TAGE taken, TAGE confident}. The SC direction is sum >= 0. The SC overrides TAGE
  when its direction differs and the magnitude of the sum is at least theta (2 theta when
  TAGE is confident). The result is the TAGE-SC direction.
- The loop entry of the set that is valid and holds the loop tag hits (the lowest way, if
  more than one). Its iteration is formed as given in Loop predictor. The loop direction
  is the opposite of the entry's direction when the iteration equals the trip count, and
  the entry's direction otherwise.
  The loop is used when it hits and its confidence is 3.
- The final direction is the loop direction when the loop is used, and the TAGE-SC
  direction otherwise. The prediction is confident when the loop is used, or when TAGE is
  confident and the SC did not override it.

Because the SC totals do not wait for the TAGE direction, P1 forms the four sums for TAGE
taken and not taken, confident and not, beside the tag compares, and the TAGE direction
only selects one of them.

A prediction reads the use-alt counter, theta, the loop table and the live IDs as they are
in its P1 cycle, and the table rows as they are at the end of its P0 cycle, which includes
a table write in the P0 cycle itself.

Records
^^^^^^^

An accept writes the record of the prediction in P2 under its ID. The record holds every
index and tag read, the provider, the alternate, the provider's counter and useful bits,
the base entry's two bits, the provider, alternate and TAGE directions, the new flag, TAGE
confidence, the SC sum and direction, the TAGE-SC direction, the loop hit, entry, use,
direction and exit bit, the entry's direction, the loop set and tag, and the push count C
of the P0 cycle after that cycle's push (see Histories). The push count is held as its distance C - C(r) from the present
count, which every push and restore moves along, and it sits in flops with the loop fields,
so a restore and the loop iteration read them in their own cycle.

An ID is live from its accept until its update, or until a restore drops it. IDs are
ordered by their distance upwards from the ID after the last update (ID 0 after reset), so
an ID is older than another when it comes first in that count. The oldest live ID is the
next to be updated.

Restore
^^^^^^^

A restore names a live ID r, says whether r is kept, and may carry a push. It shifts H and
P back by k = C - C(r) (modulo 256) bits, which returns them to what they were at r's P0
cycle after that cycle's push, and sets C to C(r). Every fold is then computed again from
the shifted register with XOR trees, the restore's push (if any) is applied, and the result
is registered at the end of the restore cycle. The live IDs younger than r are dropped, and
r as well when it is not kept. The predictions in P1 and P2 are dropped at the end of the
cycle, and a predict in the restore cycle is not taken. Bits that enter H or P from above
during the shift are zero.

A flip that comes after r's P0 cycle with no push in between inverts the bit that was newest
for r as well, and the restore leaves it inverted.

A restore with k > S is a protocol error. It is ignored and sets the error flag. The user must
also not restore an ID r that has been more than S pushes behind C at any time since its P0
cycle, even when k is within S again after a restore to a younger ID, because the bits that r
needs have left H by then. This case is not detected. Both rules hold when the user pushes at
most once per predicted block and restores only live IDs.

Update
^^^^^^

The update port takes an ID, a train flag and the resolved direction o. The update's port
cycle is U0 and the next cycle is U1.

- U0: the update must name the oldest live ID. Otherwise it is a protocol error, and the
  update is ignored and sets the error flag. At the end of U0 the ID leaves the live set.
  When train is high, the record is read, and at the end of U0 the loop table is trained
  from the ID's loop fields (see Loop predictor) and the aging count rises.
- U1: an update with train high changes the use-alt counter and theta from the record, and
  then goes on for the tables or ends there.

An update with train low only retires its ID. It is checked like any other and moves the
oldest ID on, but it reads no record, has no U1 and leaves the loop table, the aging count,
the use-alt counter, theta and the tables as they are. Its direction is ignored.

The table part is skipped unless one of these holds, judged from the record and from theta
in the U1 cycle:

1. The provider's direction differs from o and p < 8 (an allocation attempt).
2. p > 0, and the provider's counter is not saturated toward o (7 when o is taken, 0 when
   not), or the provider's and alternate's directions differ and the useful bits are not
   saturated toward the provider's correctness (3 when the provider was right, 0 when
   wrong).
3. p = 0, and the base entry is not {o, 1}.
4. The SC updates: the SC direction differs from o, or the magnitude of the sum is below
   theta.

An update that is not skipped enters the update queue of four entries at the end of U1.
No update is ever dropped, because the queue is kept from overflowing by the rule below.

The queue's head reads the rows of every table at its record's indices in a cycle in which
no predict is taken (X0), modifies them in the next cycle (X1) and writes them in the one
after (X2). A read of a row that is written in its own cycle, or in the next cycle by the
operation ahead of it, takes that write's data, so the operations of the pipeline act on one
table exactly in their order.

The pipeline takes a cycle from the predictor (a stolen cycle) in two cases:

- The cycle starts with four updates in the queue. The head reads in that cycle, so an
  update that enters at its end takes the place of the head, and the queue never holds
  more than four.
- The pipeline has waited 8 cycles. The wait counts the cycles in which the pipeline has an
  operation to issue and reads nothing, and it restarts at every read, so the operation
  that reads next inherits the wait.

``tage_fe_predict_ready_o`` is low in a stolen cycle. After init-done it is low in exactly
the stolen cycles, and every stolen cycle reads. Ready comes from a flop, so the design
decides a cycle ahead, from the queue count at the end of the cycle (the count at its start,
plus one for an update entering, less one for a read of the head) and from the wait.

Each stolen cycle serves one operation, so the predictor loses at most one predict cycle
for each update that enters the queue, and one for each row of an aging sweep. With an
update entering in every cycle, every cycle is stolen once the queue is full. This cannot
go on, because every update needs an accepted prediction, and no predict is taken while it
lasts.

The aging sweep issues rows into the same pipeline, and waits and steals by the same wait.
While it runs, the next read goes to the queue's head when the queue is full. Otherwise it
goes to the sweep's row when the queue is empty or when the last read while the sweep row
waited was an update's, and to the queue's head otherwise. So the two take turns, steady
training cannot starve the sweep, and the sweep never takes the read that a full queue
needs. The init sweep does not meet the update pipeline, because no ID is live before
init-done.

In X1 a queued update applies these rules to the rows read:

- A tagged provider's counter moves one step toward o, saturating at 0 and 7. When the
  provider's and alternate's directions (from the record) differ, its useful bits move one
  step up if the provider's direction equals o and one step down otherwise, saturating at
  0 and 3.
- A base provider's entry {prediction, hysteresis} becomes {o, 1} when the prediction
  equals o, {prediction, 0} when the hysteresis is 1, and {o, 0} otherwise.
- On an allocation attempt, the candidates are the tables j with p < j <= 8 whose entry
  has useful bits 0 in the row read. With no candidate, the useful bits of the entries of
  every table j > p move one step down, saturating at 0. Otherwise the chosen table is the
  second lowest candidate when bit 0 of the LFSR is 1 and there are two or more
  candidates, and the lowest candidate otherwise. Its entry becomes counter 4 when o is
  taken and 3 when not, useful bits 0, and the record's tag of that table. Every
  allocation attempt then steps the LFSR, and an allocation asserts
  ``tage_fe_alloc_o`` in X1.
- When the SC updates, the bias counter and the four GEHL counters move one step toward o
  (up when taken), saturating at -32 and 31.

A queued update writes, in X2, the provider's row (base or tagged), the rows of the
allocated or decremented tables, and on an SC update the bias and four GEHL rows. Only
those rows are written, and each is the row read with the rules applied.

The LFSR is 16 bits, reset to 16'hACE1, and steps as
``{lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]}``.

In U1 the use-alt counter and theta change as follows:

- Use-alt counter, 4 bits signed, reset 0: when the record's provider was new and the
  provider's and alternate's directions differed, it moves one step up if the alternate's
  direction equals o and down otherwise, saturating at -8 and 7.
- Theta (6 bits, reset 20, 4 to 63) and its counter TC (6 bits signed, reset 0): when the
  SC direction differs from o, TC rises by one, or at 31 returns to 0 and theta rises by
  one up to 63. Otherwise, when the magnitude of the sum is below theta, TC falls by one, or
  at -32 returns to 0 and theta falls by one down to 4.

The aging count (``AgingPeriodLog2`` bits, reset 0) rises by one at the end of every U0
with train high.
When it wraps to 0, the aging sweep starts in the next cycle, unless one is running.

Aging sweep
^^^^^^^^^^^

The sweep visits the rows of the tagged tables from 0 upwards, one operation per row. It
reads the row of each of T1 to T8, halves every useful field (useful becomes {0,
useful[1]}) and writes the eight rows back. It reads no other table, which is how an
observer tells its operations from an update's.

Loop predictor
^^^^^^^^^^^^^^

A loop entry holds valid, a 10-bit tag, a direction, a 10-bit trip count, a 10-bit
committed count, a 2-bit confidence and a 3-bit age. All fields are reset to 0.

Each record that hit a loop entry carries an exit bit, which says whether the path took the
exit of the entry. It is set at the accept when the final direction differs from the
entry's direction, and a restore that keeps its ID and pushes sets it again from the pushed
direction. So the exit bits follow the directions that the user follows, whether or not the
loop was used.

The iteration of a prediction that hits entry e starts from e's committed count and walks
over the live IDs whose record hit e, from the oldest to the youngest, and then over the
prediction in P2 of the same cycle if it hit e (its exit bit from its final direction). Each
of them without the exit bit adds one, and each with it sets the iteration to 0. So while an
exit of e is live, the iteration is the number of hits younger than the youngest live exit,
and the committed count does not take part. With none live, it is the committed count plus
every live hit.

For example, take a loop of trip count 4 with committed count 2 and live hits at iterations
2, 3 and 4, the last an exit. The next three predictions count 0, 1 and 2, however many
updates are still to come. When the exit commits, the committed count returns to 0 and the
live hits younger than it carry the count on.

An update moves its ID's iteration (or exit) from in flight to the committed count at the
end of U0, and an update with train low takes it out of flight without committing it. A
restore drops the younger IDs, and with them their iterations and any exits among them, so
the iteration after a restore is exactly the one that would have held had those IDs never
been predicted and the restored ID had been predicted in its pushed direction.

The iteration is formed in P1 from flops and needs no search of a table. Each way of the set
compares its set and way, not its tag, with the loop entry of every live ID, masks the hits
that have a younger live exit, and adds up the rest. The ID order comes from a mask of the IDs below the ID
after the last update, which every update moves, so a restore changes nothing but the live
set and the exit bit of the restored ID.

At the end of U0 of an update with train high and outcome o:

- When the record hit entry e and e is still valid with the recorded tag: if the loop was
  used and its direction differed from o, e becomes invalid. Otherwise, if the loop was
  used, its age rises by one up to 7, and then when o equals e's direction the committed
  count rises by one (e becomes invalid instead at 1,023), and when o differs the entry
  ends an iteration run: the confidence rises by one up to 3 when the committed count
  equals the trip count, the trip count takes the committed count and the confidence
  becomes 0 when the trip count is 0, and e becomes invalid otherwise. The committed count
  becomes 0. An entry allocated with the wrong direction for a loop then cannot cycle
  below confidence 3 for ever, and the next TAGE-SC misprediction allocates it again.
- When the record did not hit and the TAGE-SC direction differed from o: if a valid entry
  of the set holds the recorded tag, nothing changes. Otherwise the lowest way of the set
  that is invalid or has age 0 takes {valid, recorded tag, direction not o, trip 0, count
  0, confidence 0, age 7}, and with no such way the age of every way of the set falls by
  one down to 0.

Meeting rules
-------------

================================================ ==========================================
requests in one cycle                            outcome
================================================ ==========================================
predict and push                                 the prediction uses the histories after
                                                 the push, and its push count includes it
predict and flip                                 the prediction uses the histories after
                                                 the flip
push and flip                                    the flip inverts H[0] first, then the push
                                                 shifts it to H[1]
predict, push or flip, and restore               the restore wins, even when it is
                                                 rejected as an error: the predict is not
                                                 taken, push and flip are ignored
restore and accept                               the accept is taken first, then the
                                                 restore drops the IDs younger than r, the
                                                 accepted one among them if it is younger
restore of the ID in its update cycle            both take effect
update read (X0) and predict                     the predict takes the read port. An
                                                 update waits, and the next cycle is stolen
                                                 after 8 cycles or when the queue will be
                                                 full at its start
table write and a read of the same row           the read takes the write data
two updates on one row                           each acts on the row as the one ahead left
                                                 it (forwarding)
update and aging sweep on one row                the same, in the order they enter X0
update and init sweep                            no update can be live during the sweep, so
                                                 an update there is an error
accept into the ID whose update is in U0         protocol error, ignored (the ID is still
                                                 live)
accept into the ID whose update is in U1         allowed. The update uses the record read
                                                 in U0
accept of a live ID, or with no result in P2     protocol error, ignored
P1 moving into a held, full P2                   P1's prediction is dropped
================================================ ==========================================

Errors
------

Each error sets a sticky bit of ``tage_fe_error_o`` until reset, and the request is ignored:
no state changes.

=== ==========================================================================
bit error
=== ==========================================================================
0   update of an ID that is not the oldest live ID
1   restore of an ID that is not live, or more than S pushes back
2   accept of a live ID, or an accept with no valid result in P2
=== ==========================================================================

Ports
-----

The user's stage is named ``fe`` in port names.

========================== === ===== =====================================================
port                       dir width meaning
========================== === ===== =====================================================
clk_i                      in  1     clock
rst_ni                     in  1     asynchronous reset, active low
fe_tage_predict_valid_i    in  1     predict request
fe_tage_predict_id_i       in  IdW   ID of the prediction (IdW = log2 D)
fe_tage_predict_pc_i       in  48    PC (the block start in Savona-IFU), used when
                                     fe_tage_predict_late_i is low
fe_tage_predict_late_i     in  1     the PC is on fe_tage_predict_late_pc_i
fe_tage_predict_late_pc_i  in  48    PC used when fe_tage_predict_late_i is high (the
                                     BTB's fall-through in Savona-IFU)
tage_fe_predict_ready_o    out 1     from a flop. Low before init-done and in a cycle
                                     stolen by the update pipeline
tage_fe_result_valid_o     out 1     P2 holds a prediction
tage_fe_result_id_o        out IdW   its ID
tage_fe_result_taken_o     out 1     final direction
tage_fe_result_confident_o out 1     high-confidence flag
fe_tage_result_hold_i      in  1     keep P2 (the user's stage is stalled)
fe_tage_result_accept_i    in  1     keep the prediction in P2 and write its record
fe_tage_push_valid_i       in  1     push one history bit
fe_tage_push_taken_i       in  1     the direction pushed
fe_tage_push_path_i        in  1     the path bit pushed (a PC bit of the branch)
fe_tage_flip_i             in  1     invert the newest history bit
fe_tage_restore_valid_i    in  1     restore the histories to an ID
fe_tage_restore_id_i       in  IdW   the ID
fe_tage_restore_keep_i     in  1     the ID stays live
fe_tage_restore_push_i     in  1     push after the restore
fe_tage_restore_taken_i    in  1     its direction
fe_tage_restore_path_i     in  1     its path bit
fe_tage_update_valid_i     in  1     commit update
fe_tage_update_id_i        in  IdW   its ID
fe_tage_update_taken_i     in  1     resolved direction
fe_tage_update_train_i     in  1     train from the record (low: retire the ID only)
tage_fe_init_done_o        out 1     the init sweep has ended
tage_fe_alloc_o            out 1     pulse: an entry was allocated (in X1)
tage_fe_error_o            out 3     sticky protocol errors
========================== === ===== =====================================================

The late PC port serves a user whose next PC is known late in the cycle. Both PCs are
hashed into row indices side by side, and fe_tage_predict_late_i selects among the
finished indices, so the late PC passes only XOR gates and two muxes on its way to the
table macros. The select should therefore come early. The prediction is that of the
selected PC in every respect, and a user with one PC ties fe_tage_predict_late_i low.

P2 advances as follows. The prediction in P2 leaves it in any cycle in which hold is low or
an accept is taken, and P1's prediction (if any) moves in. An accept that is rejected as an
error (see Errors) counts as no accept. When P2 is valid, hold is high and no accept is
taken, P2 keeps its prediction and P1's prediction is dropped. P1 is never held.

Parameters
----------

=============== ======= ============== ===============================================
parameter       default tested range   meaning
=============== ======= ============== ===============================================
IdCount         32      8, 16, 32      D, the number of IDs
TaggedEntries   1024    256, 512, 1024 entries of each of T1 to T8
AgingPeriodLog2 18      8 to 18        updates between aging sweeps, log2
=============== ======= ============== ===============================================

Reset
-----

Reset clears the histories, the folds, the push count, the live set, the pipeline and
queue valid bits, the loop table, the use-alt counter, theta, TC, the LFSR, the aging count
and the error bits. The table contents are not reset. Instead, an init sweep writes every
row of every table, one row index per cycle from 0 to 127: tagged entries become
16'h6000 (counter 3, useful 0, tag 0), base entries {0, 1} and SC counters 0. A table with
fewer rows is written only at the row indices it has.

No table is written while ``rst_ni`` is low. The sweep starts from a flop that the first
rising edge of ``clk_i`` with ``rst_ni`` high sets, so row k is written at the rising edge
k + 2, and no write enable is high in reset or in the first cycle after it.
``tage_fe_init_done_o`` and ``tage_fe_predict_ready_o`` are high from the cycle after the
129th rising edge of ``clk_i`` with ``rst_ni`` high. Before that no predict is taken, and
an update or restore is a protocol error because no ID is live.

Observation points
------------------

The testbench mirrors the tables by watching the write ports of their RAM wrappers
(``write_i``, ``write_addr_i``, ``wdata_i``) and tells predictions from update reads by
the read ports (``read_i``, ``read_addr_i``). The instances are:

====================================== ============
instance                               table
====================================== ============
``u_tables.u_base.u_ram``              base
``u_tables.g_tagged[i].u_table.u_ram`` T(i+1)
``u_tables.u_bias.u_ram``              bias
``u_tables.g_gehl[g].u_table.u_ram``   G(g+1)
====================================== ============

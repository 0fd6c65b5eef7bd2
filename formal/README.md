# Instruction cache proofs

We prove four properties of `sav_icache` with SymbiYosys. Each proof reads the RTL, the bound
checker `rtl/icache/sav_icache_checker.sv` and the environment `sav_icache_formal.sv`, and keeps
one property of the checker's immediate assertions, with its helper invariants (the others are
left out with `FORMAL_SKIP_*` defines). The same properties and helper invariants are
concurrent assertions in the checker, on in every simulation.

Run all of them with `make formal`, which runs three tasks at a time (`FORMAL_JOBS`).
Each task prints one PASS or FAIL line, and a time-out or an undecided proof is a FAIL.

## Configuration

| parameter | value | note |
|---|---|---|
| MshrCount | 4 | 8 in `retire8_prove` |
| PbLines | 4 | |
| SetWidth | 2 | 4 sets instead of 256, so the tags and data fit in flops |
| FetchDepth | 2 | fetch response queue entries instead of 8 |
| FtqDepth | 8 | block IDs of probes compared with a free fetch pointer |
| LineBits | 5 | every request and snoop draws its line from 32 lines, 8 per set |

The environment holds reset in the first cycle and releases it for the rest of the trace. All
requests (fetch, kill, redirect including fence.i, walk, probe with its block and mark, snoop
type) and the fetch pointer are free inputs.
The interconnect returns exactly two beats per accepted AR, with RLAST on the second, in any
order between IDs and with any RRESP. A beat counts on its handshake. AC requests stay stable
until accepted, and CRREADY is asserted within 4 cycles of CRVALID.

## Results

| task | property | engine | result |
|---|---|---|---|
| snoop_prove | CRVALID within 12 cycles of the AC handshake, one AC handshake per 4 cycles | abc pdr | proved, unbounded |
| holder_bmc | a line is held at most once across array, PB and MSHRs | smtbmc bitwuzla | bounded, depth 18 |
| invalidated_bmc | no lookup issued after the CR handshake of an invalidating snoop hits the line | smtbmc bitwuzla | bounded, depth 17 |
| retire_prove | an MSHR moves out within 40 cycles of its last beat | smtbmc yices, k-induction | proved, unbounded |
| retire8_prove | the same at MshrCount 8 | smtbmc bitwuzla, k-induction | proved, unbounded |
| retire_cover | reachability of the retirement contention, see below | smtbmc yices | all 3 cover points reached by step 19 (depth 24) |

The instruction cache tasks took between 13 s and 4.5 minutes each on one core of the
development machine, and the whole `make formal`, FTQ tasks included, 4.3 minutes of wall
time with three tasks at a time while the machine carried other jobs.

## MSHR retirement

Complete MSHRs are queued in the order of their last beats, and the head is picked one cycle
ahead of its move. A move into the array waits while the second lookup stage reads the data
macros for a fetch or walk hit, and then forces the lookup slot free for one cycle, so every
pick moves within two cycles. PB promotions are picked only when no MSHR waits. An MSHR that
completes behind p others therefore moves within 2p + 4 cycles, at most 2 * MshrCount + 2
cycles after its last beat (10 cycles at MshrCount 4).

`retire_prove` proves the 40-cycle bound by k-induction, so it holds for traces of any length
and from every state that satisfies the helper invariants below, whatever snoops, promotions,
fetch and walk lookups and beats do meanwhile. The induction step starts from an unconstrained
state and assumes only asserted properties of the same task, so each helper invariant is
proven together with the bound:

- every complete MSHR is either the pick or in the retirement order, exactly once, and the
  order's count, head and tail agree
- the age since the last beat plus the remaining wait (2 cycles for each order position up to
  its own, and 1 or 2 for the pick ahead) stays within 2 * MshrCount + 2, a valid MSHR still
  waiting for beats has age zero, and a free one at most 2 * MshrCount + 2
- in the cycle after a forced move, the second lookup stage holds no fetch or walk that reads
  the data macros
- an AR, sent or queued in the fill path, belongs to a valid MSHR with no beat yet
- an open read (from its AR handshake to its RLAST handshake) belongs to a valid MSHR with no
  AR left, whose received beats are the ones the interconnect sent, the first being the
  requested chunk. The environment takes its open reads from the checker, so this ties the
  interconnect's state to the MSHRs.

The task runs at depth 20. The base case covers the first 20 cycles from reset, and the
induction step closes with two cycles of hypothesis, so no deeper run adds anything. The
whole task takes about 15 s.

`retire8_prove` runs the same proof at MshrCount 8, where the invariants give 18 cycles.
With bitwuzla its induction also closes with two cycles of hypothesis, so a depth of 3
suffices, and the task takes about 40 s. Yices did not finish that induction within 5
minutes, and abc pdr on the MshrCount 4 task reached frame 17 in 5 minutes without a result.

At MshrCount 24, the default build, the invariants give only 50 cycles, so the 40-cycle bound
there also relies on the R channel delivering one beat per cycle, which the proof does not
use. The simulation assertion `retire_bound` checks it in every test of that build.

`retire_cover` shows that the environment leaves this contention open from reset, so the
proof is not vacuous. Every MSHR is valid while a forced move (a fetch or walk hit holding
the data macros), a snoop lookup and a waiting PB promotion meet in one cycle at step 11.
All four MSHRs are complete at once at step 16, and a retirement age of 6 cycles
(2 * MshrCount - 2) is reached at step 19. In separate runs an age of 7 was reached at step
23, and an age of 8 was not reached up to step 26 before we stopped the run after 5
minutes, so we do not know how close the 10-cycle invariant is to the worst case.

The `holder_prove` and `invalidated_prove` tasks try unbounded proofs with abc pdr. Neither
finished within 5 minutes, so they are not in `make formal`.

## Checks of the checks

We ran each proof on a copy of the RTL with one fault put in by hand. The second-stage MSHR
compare forced to miss fails `holder_bmc` at step 6. Snoops that no longer clear the valid bit
fail `invalidated_bmc` at step 12.

Two faults delay a retirement past 40 cycles:

- An MSHR 0 that never moves fails `retire_prove` in its base case at step 18, on the order
  and wait invariant, and `retire8_prove` fails in its induction step. A 52-cycle BMC of the
  40-cycle assertion alone (helper invariants taken out, smtbmc yices) fails at step 49,
  after 2.5 minutes.
- A pick that never forces the lookup slot free, so that fetch and walk hits can hold a move
  into the array back, fails `retire_prove` in its base case at step 17, on the same
  invariant. The same fault fails `retire_bound` in `make test-icache` (default build, beat0
  test, seed 4) and the concurrent `retire_order` assertion in three tests of the small
  build. A 60-cycle BMC of the 40-cycle assertion alone was stopped in its 53rd step after
  11 minutes.

# Fetch target queue proofs

`ftq.sby` proves the pointer invariants of `sav_ftq` with abc pdr, so the results hold for
traces of any length. The properties are the immediate form in the `FORMAL` branch of
`rtl/ftq/sav_ftq_checker.sv`, and they are proven together because each one strengthens
the induction of the others:

- the tail is at most FtqDepth blocks ahead of the commit pointer
- fetch and prefetch lie in [commit, tail], measured as distances from commit so that the
  order holds across the wrap of the block ID
- no push is accepted while the queue is full

The environment `sav_ftq_formal.sv` holds reset in the first cycle. Push, advance, redirect,
resteer and PFE translation writes are free inputs, limited only by these rules:

| input | rule |
|---|---|
| redirect | R in [commit, fetch], upper ID bits zero, a kept R below the tail, a dropped R not the block whose last update comes in the same cycle |
| commit update | in order, for a block in [commit, tail), a last update only for the block at the commit pointer and only once fetch has passed it |
| resteer | R in [commit, fetch] and below the tail, a dropped R not the block whose last update comes in the same cycle, ignored when a redirect comes in the same cycle |
| fetch and PFE advance | only while their valid is high, unless a redirect or resteer comes in the same cycle |

Redirects, resteers and commits may come in any cycle after reset, not only after
init-done. The back end keeps its own commit pointer by counting last updates, and reads
fetch and tail from the FTQ outputs.

A last update needs the whole block delivered, and fetch passes a block before its last
chunk is delivered, so the commit pointer can never pass fetch. The specification states
this rule, and the checker asserts it in simulation. Without it the commit pointer can
overtake fetch and the proof fails at step 5. The task `ftq8_tail_rule_prove` shows this
case (define `FORMAL_COMMIT_TO_TAIL`) and is left out of `make formal` because it is
expected to fail.

| task | FtqDepth | engine | result |
|---|---|---|---|
| ftq8_prove | 8 | abc pdr | proved, unbounded |
| ftq16_prove | 16 | abc pdr | proved, unbounded |
| ftq8_cover | 8 | smtbmc bitwuzla | all 7 cover points reached by step 17 (depth 40) |
| ftq8_tail_rule_prove | 8 | abc pdr | fails at step 5, as described above |

The cover points are a full queue with a last update and a push in one cycle, a full queue
after the commit pointer has wrapped, a kept redirect while full, a dropped redirect after
the wrap, kept and dropped resteers, and fetch dragging the prefetch pointer. Each proof
takes under 30 seconds.

## Checks of the checks

We ran `ftq8_prove` on a copy of the RTL with one fault put in by hand each time. A
prefetch pointer that is no longer moved up by fetch fails the prefetch order at step 6.
A kept redirect that sets the tail to R instead of R+1 fails the tail bound at step 5. A
push that ignores the full flag fails the tail bound at step 11, and a bounded run with
smtbmc shows the push into the full queue one step earlier.

# sav_tage history proofs

`tage.sby` proves two properties of `sav_tage_hist`, the history block of the TAGE-SC-L
predictor, in the environment `sav_tage_hist_formal.sv`. The environment holds reset in the
first cycle. Push, flip, restore and the restore's push are free inputs, limited as the top
limits them: no push or flip in a restore cycle, and a restore depth of at most Slack.

- Fold invariant: every folded register equals the XOR fold of the first L bits of the
  history register, unused upper bits zero. The environment forms the reference a chunk of W
  bits at a time, where the design folds bit by bit.
- Restore exactness: the environment keeps one checkpoint, taken in a free cycle from the
  values a predict would record (after the flip and push of that cycle). After a restore to
  the checkpoint's push count, the first L bits of H, the first 16 bits of P and C equal the
  checkpoint with the restore's push applied. A flip with no push since the checkpoint inverts
  its newest bit as well. Restores to younger points keep the checkpoint, and a restore to an
  older point drops it. So does a fall of more than Slack pushes behind C, because the user
  may not restore such an ID.

The restore proof also holds a helper invariant, that the checkpoint sits in H and P shifted
by the pushes since it was taken. The same two properties, with a checkpoint for every ID, are
concurrent assertions of `rtl/tage/sav_tage_checker.sv` (`assert_fold_invariant`,
`assert_restore_exact`), on in every simulation of sav_tage.

| task | lengths | Slack | IndexWidth | property | engine | result |
|---|---|---|---|---|---|---|
| hist_fold_prove | 5 to 300 | 40 | 10 | fold invariant | smtbmc bitwuzla, k-induction | proved, unbounded |
| hist_fold8_prove | 5 to 300 | 16 | 8 | fold invariant | smtbmc bitwuzla, k-induction | proved, unbounded |
| hist_restore_prove | 3 to 23 | 40 | 8 | restore exactness | smtbmc bitwuzla, k-induction | proved, unbounded |
| hist_full_restore_prove | 5 to 300 | 4 | 8 | restore exactness | smtbmc bitwuzla, k-induction | proved, unbounded |
| hist_cover | 3 to 23 | 6 | 8 | reachability | smtbmc bitwuzla | all 5 cover points reached by step 8 (depth 24) |

The fold tasks run the default and smallest builds exactly. The short lengths of
`hist_restore_prove` (3, 5, 8, 11, 13, 17, 20 and 23 for T1 to T8, and 6, 10, 19 and 23 for
G1 to G4) still wrap every fold at least twice. Each induction closes within its depth of 4.
The five tasks took between 5 and 42 s each with two at a time. The restore proof at full
lengths and Slack 40 did not finish its induction step within 15 minutes, so it is not in
`make formal`.

The cover points are restores to the checkpoint at depths 0, 1 and Slack, a restore after a
flip of the checkpoint's newest bit, and a restore after a restore to a younger point.

## Loop counts across restores

`sav_tage_loop_formal.sv` runs two copies of `sav_tage_loop`. The full copy sees every
accept and restore. The correct-path copy sees only the accepts that the environment does
not mark as wrong-path and the restores to its own IDs, so it holds the state that would
have held had the wrong-path IDs never been predicted. Once a wrong-path ID is live, every
later accept is on the wrong path, and updates retire the oldest live ID, which is on the
correct path. Whenever no wrong-path ID is live, which holds after the restore that drops
the last of them, the iterations of all four ways of any set and the P1 loop fields of the
two copies must be equal. Helper invariants keep the tables, the ID order mask and the
records and exit bits of correct-path IDs equal.

The same property is the concurrent assertion `assert_loop_restore_exact` of
`rtl/tage/sav_tage_checker.sv`, on in every simulation of sav_tage. A simulation has no copy
that never saw the wrong path, so the checker keeps its own live set and ID order from the
accepts, restores and updates, and its own hit, entry, direction and exit bit for each ID.
In every cycle the iteration of each way of the P1 set must equal the committed count of
the entry walked over those live IDs from the oldest and then over P2. After a restore this
is the count that the correct-path copy holds. The table's committed count is taken from the
design, because training is checked against the reference model and this property is about
the in-flight part.

| task | IdCount | engine | result |
|---|---|---|---|
| loop_restore_prove | 4 | smtbmc bitwuzla, k-induction | proved, unbounded (25 s) |
| loop_restore8_prove | 8 | smtbmc bitwuzla, k-induction | proved, unbounded (29 s) |
| loop_cover | 4 | smtbmc bitwuzla | all 3 cover points reached by step 5 |

A copy of `sav_tage_loop.sv` whose P1 compare ignores the live set fails
`loop_restore_prove` in its base case at step 2. The same copy fails
`assert_loop_restore_exact` in `test-tage-random` (32 IDs, seed 1) at time 1805, and a copy
whose restore leaves the exit bit of the kept ID as it was fails it at time 12875.

## Checks of the checks

We ran the proofs on copies of `sav_tage_hist.sv` with one fault put in by hand. A flip that
no longer toggles the 9-bit folds fails `hist_fold_prove` at step 2. A restore of depth 2
that shifts the path register by 3 fails the induction of `hist_restore_prove`, and a 10-step
BMC of the same task shows the fault at step 5.

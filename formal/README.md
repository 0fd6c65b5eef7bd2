# Instruction cache proofs

We prove four properties of `sav_icache` with SymbiYosys. Each proof reads the RTL, the bound
checker `rtl/icache/sav_icache_checker.sv` and the environment `sav_icache_formal.sv`, and keeps
one property of the checker's immediate assertions (the others are left out with
`FORMAL_SKIP_*` defines). The same properties are concurrent assertions in the checker, on in
every simulation.

Run all of them with `make formal`.
Each task prints one PASS or FAIL line, and a time-out or an undecided proof is a FAIL.

## Configuration

| parameter | value | note |
|---|---|---|
| MshrCount | 4 | |
| PbLines | 4 | |
| SetWidth | 2 | 4 sets instead of 256, so the tags and data fit in flops |
| FetchDepth | 2 | fetch response queue entries instead of 8 |
| LineBits | 5 | every request and snoop draws its line from 32 lines, 8 per set |

The environment holds reset in the first cycle and releases it for the rest of the trace. All
requests (fetch, kill, redirect including fence.i, walk, probe, snoop type) are free inputs.
The interconnect returns exactly two beats per accepted AR, with RLAST on the second, in any
order between IDs and with any RRESP. AC requests stay stable until accepted, and CRREADY is
asserted within 4 cycles of CRVALID.

## Results

| task | property | engine | result |
|---|---|---|---|
| snoop_prove | CRVALID within 12 cycles of the AC handshake, one AC handshake per 4 cycles | abc pdr | proved, unbounded |
| holder_bmc | a line is held at most once across array, PB and MSHRs | smtbmc bitwuzla | bounded, depth 18 |
| invalidated_bmc | no lookup issued after the CR handshake of an invalidating snoop hits the line | smtbmc bitwuzla | bounded, depth 17 |
| retire_bmc | an MSHR moves out within 40 cycles of its last beat | smtbmc bitwuzla | bounded, depth 50 |
| retire_tight_bmc | the same with a bound of 12 cycles, which implies the 40-cycle bound | smtbmc bitwuzla | bounded, depth 36 |

Each task took between 18 s and 4 minutes on one core of the development machine, and the
whole run about 7.5 minutes.

A bounded proof only covers traces of that many cycles from reset. An MSHR completes at the
earliest in cycle 7, so `retire_bmc` at depth 50 only reaches the first fill or two. The
tighter bound of `retire_tight_bmc` is checked over MSHRs completing in the first 22 cycles,
with several fills and moves competing (the checker takes the bound from `FORMAL_RETIRE_BOUND`). At MshrCount 4 a move waits for at most four complete
MSHRs ahead of it, and each move takes at most two cycles, so 12 cycles holds with margin. A
bound of 6 fails at depth 24, which shows that the search reaches real contention.

The `holder_prove`, `invalidated_prove` and `retire_prove` tasks try unbounded proofs with abc
pdr. None of them finished within 5 minutes, so they are not in `make formal`.

## Checks of the checks

We ran each bounded proof on a copy of the RTL with one fault put in by hand. The second-stage
MSHR compare forced to miss fails `holder_bmc` at step 6. Snoops that no longer clear the
valid bit fail `invalidated_bmc` at step 12. An MSHR 0 that never moves fails
`retire_tight_bmc` at step 21, but `retire_bmc` at depth 50 did not find it within 10 minutes.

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

# Instruction cache proofs

We prove four properties of `sav_icache` with SymbiYosys. Each proof reads the RTL, the bound
checker `rtl/icache/sav_icache_checker.sv` and the environment `sav_icache_formal.sv`, and keeps
one property of the checker's immediate assertions (the others are left out with
`FORMAL_SKIP_*` defines). The same properties are concurrent assertions in the checker, on in
every simulation.

Run all of them with `make formal` once `formal/formal.mk` is included by the top Makefile.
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

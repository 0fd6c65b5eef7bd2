# Savona-IFU

Savona-IFU is the decoupled instruction-delivery front end of an RV64GC server core. A
basic-block predictor runs ahead of fetch and fills a fetch target queue. Fetch reads the
queue and delivers up to 32 bytes of 16-bit parcels per cycle to decode, and a coherent
64 KiB L1 instruction cache fetches misses over an AMBA ACE master. A BTB miss is prefilled
from predecoded lines, and prefetch runs from the FTQ ahead of fetch.

The repository also holds `sav_tage`, a TAGE-SC-L direction predictor with folded histories
and speculative history repair. It is a block of its own with its own top, file lists
(`rtl/tage.f`, `rtl/tage_macros.f`, `rtl/tage_sim.f`), specification and tests. The default
build of Savona-IFU predicts directions with a gshare table, and the build parameter
`UseTage` puts sav_tage in its place (the TAGE build). Both builds are tested.

```
                 redirect, commit update
   back end ─────────────┬──────────────────────────────┐
                         v                              v
   ┌─────────────────────────────┐  push  ┌───────────────────────┐
   │ sav_bpu                     │───────>│ sav_ftq               │
   │  B0-B2, gshare or sav_tage, │        │  32 blocks, commit,   │
   │  RAS, walk                  │        │  fetch, prefetch and  │
   │  ┌─────────┐ ┌───────────┐  │        │  tail pointers        │
   │  │ sav_btb │ │ sav_predec│  │        └──────┬─────────┬──────┘
   │  └─────────┘ └───────────┘  │               │         │
   └──────────────┬──────────────┘               │         │
                  │ walk probes                  v         v
                  │                      ┌───────────┐ ┌──────────┐
                  │                      │ sav_fetch │ │ sav_pfe  │
                  │                      │ align,    │ │ scan,    │──> translation
                  │                      │ splice    │ │ prefetch │    (arbitrated)
                  │                      └─────┬─────┘ └────┬─────┘
                  v                            v            v
   ┌─────────────────────────────────────────────────────────────┐
   │ sav_icache: tags, data, MSHRs, snoops, fence.i, ACE master  │<──> ACE
   └─────────────────────────────────────────────────────────────┘
   sav_fetch ──> decode packets          sav_csr <──> APB registers
```

## Features

- Basic-block BTB of 4,096 entries (4-way, 1,024 to 4,096) with in-page targets stored as
  offsets, a 256-entry far-target table, a 32-entry prefetch FIFO searched beside the ways,
  and one write queue for installs, promotions and training.
- 16K-entry gshare table on 1R1W macros and a 32-entry RAS with checkpoints. The BPU predicts
  one block per cycle on fall-through blocks and one every second cycle after a taken branch.
- TAGE build option (`UseTage`) at the same block rates, with predictions named by FTQ slot,
  history pushed, flipped and restored by the BPU, and an update for every committed block.
- Probe walk on a BTB miss over up to four L1-I lines, which installs the block in the BTB
  and puts the later branches of the line into the prefetch FIFO.
- 32-entry FTQ (8 to 32) with a one-cycle redirect flush that keeps or drops the named block.
- Fetch alignment and splicing across 32-byte, 64-byte and page boundaries, fault packets,
  and a resteer when a stale BTB entry ends a block inside an instruction.
- 64 KiB 4-way physically indexed L1-I with one shared lookup pipeline, 24 MSHRs (4 to 24),
  a 16-line prefetch buffer (4 to 16), ReadClean misses, snoops answered within 12 cycles
  and fence.i. A hit reaches fetch four cycles after its request.
- Fetch-directed prefetch from the FTQ and throttled prefetch of 0 to 8 lines during a walk.
  The prefetch pointer returns to fetch after a demand miss on a line it had passed, and a
  page dropped by the ITLB is scanned again once a demand request has translated it.
- APB registers for prefetch control, a sticky protocol-error status and 64-bit event
  counters, with the C header `include/sav_ifu_regs.h`.
- sav_tage: a base table of 8,192 two-bit entries, eight tagged tables of 1,024 entries (256
  to 1,024) with history lengths 5 to 300, a statistical corrector, a 32-entry loop predictor,
  histories restored to any live prediction in one cycle, and per-ID records for the updates.

The ports and registers are specified in `doc/interface.rst` and sav_tage in `doc/tage.rst`.
The review of the plan is in `doc/design_review.rst`, the Murphi models in
`doc/protocol_models.rst`, the test plan and run notes in `doc/verification.rst`, and the
synthesis and layout notes in `doc/implementation.rst`.

## Build and test

CI runs `make lint test elab coverage mutants formal` from `.ci/run`. Its last run on a clean
clone took 40 minutes on 8 cores, above the half hour aimed at (mutants and eqy took 24).

| make target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default and smallest builds, each also as a TAGE build, and on sav_tage at two sizes, then the Verible format check |
| `test` | self-checking unit and top-level tests on fixed seeds, assertions on, every flop and RAM started from random values |
| `elab` | Yosys on the builds of `lint`, failing on any latch, combinational loop, undriven or multiply driven net |
| `coverage` | the gating tests with line, branch and user coverage, failing below 90% of lines or branches, on a cover point not hit or on a failing test (exclusions in `dv/coverage/exclusions.tsv`) |
| `mutants` | the 38 rows of `dv/mutants/mutants.tsv` (30 of Savona-IFU, 8 of sav_tage), each on a copy of the tree against its test, and the eqy proofs of the waived survivors |
| `formal` | SymbiYosys proofs on sav_icache and sav_ftq at small sizes and on the history of sav_tage (`formal/README.md`) |
| `model` | the Murphi protocol models, outside CI (apt package rumur, about 5 minutes) |
| `synth` | synthesis and OpenSTA at the slow corner of the full-size default build, or of one unit (`UNIT=`), the smallest build (`SIZES=small`) or the TAGE build (`TAGE=1`) |
| `pnr` | layout of one unit or part (`UNIT=<part> SIZES=small`) at the WC and BC corners, followed by `pnr-check` |
| `pnr-check` | fails unless every net is routed, the router leaves no DRC violation, setup and hold slack are non-negative at both corners, and the clock insertion delay is within 50 ps of the part's line in `syn/constraints.sdc` |
| `gate-test` | the netlist of `make synth UNIT=sav_top SIZES=small` runs the program of `test-top-branchy-small` under Verilator with the ASAP7 cell models, without the bound checkers |
| `gate-x` | the same netlist in Icarus Verilog with every flop and RAM at X, failing on the first control output that is X or Z |

Each top-level, target and corner test has a twin named after it plus `-tage`, which runs the
same program, plusargs and checks in the TAGE build with the reference model of sav_tage and
the history checker bound into its instance. `make test` and `make coverage` run both.

We use Verilator 5.052, slang, Yosys with read_slang, Verible, SymbiYosys, eqy, Icarus Verilog
13, rumur, the OpenROAD flow in `$FLOW_HOME` and the apt packages gcc-riscv64-unknown-elf,
binutils-riscv64-unknown-elf, picolibc-riscv64-unknown-elf and device-tree-compiler. Spike
comes from the PyPI package `spike`, which `make venv` installs under `build/`.

## Measured results

Targets are those of the requirements. A TAGE figure comes from the `-tage` twin of the
named test, and an empty cell was not measured in that build.

| figure | target | gshare build | TAGE build | make target |
|---|---|---|---|---|
| sequential delivery, 256 KiB loop, LLC at 48 cycles, 20,000 cycles | >= 28 B/cycle | 28.98 B/cycle | 28.98 B/cycle | `test-target-sequential` |
| prefetch coverage of demand misses, 290 KiB call web | >= 70% | 95.7% | 94.6% | `test-target-coverage` |
| cold-BTB prefill of first-seen taken direct branches, 400 functions | >= 75% | 96.8% (far calls 96.5%) | 94.5% (far calls 94.2%) | `test-target-cold-btb` |
| snoop answer, AC handshake to CRVALID | <= 12 cycles | 3 cycles in every run | | all top-level tests |
| BPU rate on a one-block taken loop | 1 block / 2 cycles | 2.000 cycles per block | 2.000 cycles per block | `test-bpu`, `test-top-r9` |
| MSHR retirement after the last beat | <= 40 cycles | proved by k-induction at 4 and 8 MSHRs (at most 10 and 18 cycles), asserted in simulation at 24 | | `formal` |
| FTQ pointer order at depths 8 and 16 | holds | proved, unbounded | | `formal` |
| snoop answer within 12 cycles, 4 MSHRs and 4 PB lines | holds | proved, unbounded | | `formal` |
| one holder per line across array, PB and MSHRs | holds | bounded proof, depth 18 | | `formal` |
| no lookup hit after an invalidating snoop's CR handshake | holds | bounded proof, depth 17 | | `formal` |
| RTL lines / branches, cover points | >= 90% / >= 90%, all hit | Savona-IFU files 100.0% of 1,153 / 99.7% of 910, all of `rtl/` 100.0% of 1,382 / 99.2% of 1,136, 178 of 178 cover points | merged with the gshare build | `coverage` |
| mutants, 30 one-line faults | killed or proved equivalent, at most 2 waived | 28 killed, 2 waived with eqy proofs (M07, M25) | | `mutants` |
| worst setup slack before placement, slow corner, 333 MHz | >= 0 | +928.6 ps, TNS 0 (full size), +1,007.8 ps (smallest build) | +106.7 ps, TNS 0 (sav_bpu, smallest build) | `synth` |
| small netlist against the Spike stream of `test-top-branchy-small` | passes | passes, 27,108 cycles and 7,083 packets as in the RTL run | | `gate-test` |
| small netlist from X, control outputs known | every output known | none unknown over 653 edges (init-done after E515, 14 ARs, 16 packets, 2 snoops, 2 APB reads) | | `gate-x` |
| layout at WC and BC, smallest build | routed, no DRC, slack >= 0 | not met (see Layout) | not met | `pnr` |

### sav_tage

| figure | target | measured | make target |
|---|---|---|---|
| mispredictions at 32 IDs and 1,024 entries, against a model of the 16K-entry gshare on the same traces | lower on loop and long-correlation traces | loops 1.7 against 4.2, long correlation 13.2 against 28.0 per 1,000 branches (`tage_kernels` 41.4 against 67.6) | `test-tage-trace` |
| predictions and table writes against the reference model | no mismatch | none in 7 runs of 40,000 cycles at 32/1,024, 16/512 and 8/256 (about 188,000 predictions and 115,000 updates), two with two resets in traffic | `test-tage-random` |
| correct-path predictions with wrong paths up to the deepest restore | equal to a run without them | equal over 3,000 branches at 32 and 8 IDs (deepest restores 191 and 182 pushes) | `test-tage-wrong-path` |
| review rows TR1 to TR4, the flip, meeting rules, errors, first predict after init | each passes and is reached | 23 runs pass | `test-tage-directed` |
| init-done after reset release | 128 cycles | cycle 128 | `test-tage-directed` |
| folded-history invariant and restore exactness | proved | unbounded (k-induction) at 32 and 8 IDs, restore at full lengths with Slack 4 and at short lengths with Slack 40 | `formal` |
| lines / branches of `rtl/tage/`, cover points | >= 90% / >= 90%, all hit | 100.0% of 229 / 97.3% of 226, 28 of 28 | `coverage` |
| mutants, 8 one-line faults | killed or proved equivalent | 6 killed, 2 proved equivalent by eqy and waived (M36, M37) | `mutants` |
| worst setup slack before placement, slow corner, 333 MHz | >= 0 | +134.9 ps, TNS 0 (32 IDs, 1,024 entries), +265.0 ps (8 IDs, 256 entries) | `synth UNIT=sav_tage` |
| P1 path, table macro to the P2 direction flop | | 1,385.5 ps, +1,595.6 ps slack | `synth UNIT=sav_tage` |
| layout at WC and BC | routed, no DRC, slack >= 0 | not laid out with the present RTL | `pnr UNIT=sav_tage` |

### Synthesis

Before placement only data pins are timed, with ideal clocks and no wires. The full-size
default build (`make synth`) has 445,765 cells, 96,627 um2 and 26 macros, with a worst setup
slack of +928.6 ps and TNS 0. The smallest build (`make synth UNIT=sav_top SIZES=small`) has
231,230 cells and +1,007.8 ps, and sav_bpu of the small TAGE build 132,154 cells and +106.7 ps
(`make synth UNIT=sav_bpu SIZES=small TAGE=1`).

### Layout under the previous port timing

The design is far past 40,000 cells, so layout uses the smallest tested build (BTB 1,024,
FTQ 8, MSHRs 4, PB 4), one unit or part at a time, from the one config and SDC in `syn/`.
sav_csr, sav_pfe, sav_fetch, sav_ftq and sav_xlate_arb are laid out whole, and sav_bpu and
sav_icache by their parts. Each row is `make pnr UNIT=<part> SIZES=small` of the present RTL,
and sav_icache_mshr ran with its line reads for the fill at 1.0 ns instead of 1.1 ns.

Every figure in the table below was measured under the previous port-timing table, which
timed each port from the ideal clock at the pin of its part. `syn/constraints.sdc` now uses
a per-part clock-latency model, and every part will be laid out again. The layout sign-off
is not met, because sav_btb and sav_icache_arrays are not routed, sav_bpu_ras has not
finished, sav_bpu_pred of the TAGE build misses setup and sav_tage is not laid out by parts.

| part | corner | routed, DRC | setup WNS / TNS | hold WNS |
|---|---|---|---|---|
| sav_csr | WC | yes, 0 | +175.8 / 0 ps | +23.9 ps |
| sav_csr | BC | yes, 0 | +340.8 / 0 ps | +23.3 ps |
| sav_pfe | WC | yes, 0 | +17.9 / 0 ps | +12.4 ps |
| sav_pfe | BC | yes, 0 | +63.9 / 0 ps | +21.7 ps |
| sav_ftq | WC | yes, 0 | +2.1 / 0 ps | +62.1 ps |
| sav_ftq | BC | yes, 0 | +319.7 / 0 ps | +33.9 ps |
| sav_fetch | WC | yes, 0 | +15.5 / 0 ps | +61.7 ps |
| sav_fetch | BC | yes, 0 | +66.9 / 0 ps | +29.5 ps |
| sav_xlate_arb | WC | yes, 0 | +8.8 / 0 ps | 0.0 ps |
| sav_xlate_arb | BC | yes, 0 | +112.6 / 0 ps | 0.0 ps |
| sav_btb | WC | not routed | -171.8 ps after clock-tree synthesis | repair stopped 308 ps short |
| sav_btb | BC | not routed | not reached | not reached |
| sav_bpu_walk | WC | yes, 0 | +76.0 / 0 ps | +43.9 ps |
| sav_bpu_walk | BC | yes, 0 | +345.9 / 0 ps | +27.7 ps |
| sav_bpu_ras | WC | not finished | +170.0 / 0 ps after global routing | not reached |
| sav_bpu_ras | BC | not finished | not reached | not reached |
| sav_bpu_pred | WC | yes, 0 | +6.4 / 0 ps | 0.0 ps |
| sav_bpu_pred | BC | yes, 0 | +54.0 / 0 ps | 0.0 ps |
| sav_bpu_pred, TAGE build | WC | yes, 0 | -284.8 / -12,750.7 ps | 0.0 ps |
| sav_bpu_pred, TAGE build | BC | yes, 0 | -188.6 / -8,558.0 ps | 0.0 ps |
| sav_bpu_train | WC | yes, 0 | +309.6 / 0 ps | +16.3 ps |
| sav_bpu_train | BC | yes, 0 | +462.5 / 0 ps | +24.0 ps |
| sav_icache_arrays | WC | not routed | -417.1 / -963,853 ps after clock-tree synthesis | not reached |
| sav_icache_arrays | BC | not routed | not reached | not reached |
| sav_icache_fetchq | WC | yes, 0 | +42.3 / 0 ps | +52.5 ps |
| sav_icache_fetchq | BC | yes, 0 | +304.8 / 0 ps | +22.6 ps |
| sav_icache_fill | WC | yes, 0 | +43.4 / 0 ps | 0.0 ps |
| sav_icache_fill | BC | yes, 0 | +126.2 / 0 ps | 0.0 ps |
| sav_icache_lookup | WC | yes, 0 | +2.1 / 0 ps | +8.4 ps |
| sav_icache_lookup | BC | yes, 0 | +80.1 / 0 ps | +19.7 ps |
| sav_icache_move | WC | yes, 0 | +16.3 / 0 ps | +64.1 ps |
| sav_icache_move | BC | yes, 0 | +61.6 / 0 ps | +31.9 ps |
| sav_icache_mshr | WC | yes, 0 | +3.6 / 0 ps | +33.1 ps |
| sav_icache_mshr | BC | yes, 0 | +177.9 / 0 ps | +28.6 ps |
| sav_icache_pb | WC | yes, 0 | +4.2 / 0 ps | +57.3 ps |
| sav_icache_pb | BC | yes, 0 | +230.6 / 0 ps | +32.3 ps |
| sav_icache_snoop | WC | yes, 0 | +346.1 / 0 ps | +8.3 ps |
| sav_icache_snoop | BC | yes, 0 | +486.2 / 0 ps | +31.9 ps |
| sav_icache_walk | WC | yes, 0 | +10.6 / 0 ps | +16.1 ps |
| sav_icache_walk | BC | yes, 0 | +282.1 / 0 ps | +20.7 ps |

## Known issues

`make test` runs the failing `test-tage-short-loop` (below) without gating on it, and every
other test passes and gates. Notes on narrow test cases are in `doc/verification.rst`.

- PB data (16 x 512 bits) and MSHR line buffers (24 x 512 bits) stay in flops above the
  4,096-bit limit, because each needs two line reads and a write in the cycle of the address.
- MSHR retirement is proved at 4 and 8 MSHRs only, and the one-holder and no-hit proofs are
  bounded (depths 18 and 17), because their unbounded runs did not finish in 5 minutes.
- Four mutants are waived, two more than allowed (M07 and M25 of Savona-IFU, M36 and M37 of
  sav_tage), because all four are proved equivalent by eqy and no row may leave the table.
- With 32 translations, fetch misses on about four lines at the start of each new page,
  because the re-scanned prefetches start only once fetch has translated the page.
- The prefetch engine's list of two pages dropped by the ITLB can be held until the next
  redirect by pages that fetch never translates on demand, which stops later re-scans (found
  by reasoning, no test builds it).
- The gshare build has no test of a synchronized reset that starts low before the first
  clock edge, because only the TAGE twin checks it (seeds 1 to 60 pass outside `make test`).
- The BPU still pushes a BTB-miss flag per block that the FTQ does not store, because no unit
  reads it, so one unused-bit lint waiver remains in sav_ftq.
- A branch that straddles the end of the fourth walked line is folded into the sequential
  entry, so its first execution mispredicts.
- In the TAGE build no test reaches a flush that names the block in B2 (review row TR10),
  because the back-end model names the FTQ tail only when B2 is empty.
- `expired_q` of the prefetch engine's probe queue is set from the throttled bit of unwritten
  slots, whose flops have no reset, but a push clears it before any read.
- `dv/targets/sav_tgt_top.sv` waits for init-done once without waiting for the reset release
  first, and no result depends on it because each run task waits again.
- sav_btb and sav_icache_arrays are not routed, because their own clock trees reach flops and
  macros 0.4 to 0.66 ns after the clock pin, which the previous port-timing table ignores.
- sav_bpu_ras has not finished layout, because its run was still in detailed routing.
- sav_bpu_pred of the TAGE build misses setup by 284.8 ps at WC, because the candidate start
  crosses earlier than the BTB answer that it passes on to sav_tage.
- sav_tage has no layout, because its parts have no port times yet and a whole layout did not
  finish, and the 20 cells that sav_icache keeps in no part are in no layout.
- Under a predict in every cycle most training updates of sav_tage are dropped (5,455 of 6,078
  in case `tr2` of `test-tage-directed`, 139 of 1,839 in `test-top-branchy-tage`), because an
  update must wait for a table read cycle without a predict and the queue holds four.
- The loop predictor of sav_tage mispredicts short loops under long update latency (review
  row TR7), because its committed count restarts only when an exit commits, so
  `test-tage-short-loop` fails (loop part 587 of 20,000 branches at 40 cycles, floor 8,000).
- A restore of an ID that once fell more than S pushes behind is not detected, because the
  specification states it as a rule on the user of sav_tage.
- While reset is held, the init sweep of sav_tage writes row 0 of every table in every cycle.
- In the TAGE build a BTB hit on an aliased entry can push a not-taken bit for a conditional
  the block does not hold, which costs accuracy only and is counted by the history checker.

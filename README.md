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
clone of the present RTL (CI=true, empty HOME) passed in 97 minutes on 8 cores, beside a
second copy of the same run, a layout, a synthesis and a gate-level build: lint, `make test`
(97 targets), elab, `make coverage`, both mutant tables (28 killed, 2 waived with their eqy
proofs, each) and `make formal`. It has not been timed on an idle machine against the half
hour aimed at.

| make target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default and smallest builds, each also as a TAGE build, and on sav_tage at two sizes, then the Verible format check |
| `test` | self-checking unit and top-level tests on fixed seeds, assertions on, every flop and RAM started from random values |
| `elab` | Yosys on the builds of `lint`, failing on any latch, combinational loop, undriven or multiply driven net |
| `coverage` | the gating tests with line, branch and user coverage, failing below 90% of lines or branches, on a cover point not hit or on a failing test (exclusions in `dv/coverage/exclusions.tsv`) |
| `mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv` (Savona-IFU) and the 30 of `dv/mutants/mutants_tage.tsv` (sav_tage), side by side, each on a copy of the tree against its test, with the eqy proofs of each table's waived rows beside them and one summary line per table |
| `formal` | SymbiYosys proofs on sav_icache and sav_ftq at small sizes and on the history and loop counts of sav_tage (`formal/README.md`) |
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
| prefetch coverage: share of the correct-path accesses that miss with prefetch off and hit the PB or join a prefetch MSHR with prefetch on, 288 KiB call web | >= 70% | 85.8% of 3,840 (counter ratio 96.0%) | 86.6% of 3,941 (counter ratio 95.3%) | `test-target-coverage` |
| cold-BTB prefill of first-seen taken direct branches, 400 functions | >= 75% | 96.8% (far calls 96.5%) | 94.5% (far calls 94.2%) | `test-target-cold-btb` |
| snoop answer, AC handshake to CRVALID | <= 12 cycles | 3 cycles in every run (checked by the ACE model) | 3 cycles in every run | all top-level tests, `test-top-r8-flood` |
| fall-through blocks of 6 to 16 bytes at decode, warm L1-I and BTB | 1 block / cycle less the taken branch of each lap (0.988) | 0.988 blocks / cycle (smallest build, FTQ of 8: 0.794, INFO line) | 0.988 blocks / cycle (smallest: 0.794) | `test-target-block-rate` |
| blocks of 30 to 34 bytes at decode, same loop | 97% of 30.87 B/cycle | 28.15 B/cycle (not met) | 28.15 B/cycle (not met) | `test-target-block-rate-long` |
| prefetch along a chain of 150 jumps 1 KiB apart, cold BTB, THROTTLE.DEPTH 4, cycles 2,000 to 26,000 | prefetches in every 1,000 cycles, misses <= 30% of prefetch off | 24 of 24 windows, 8 against 2,137 misses (smallest build: 10 of 24, 1,093 against 1,112, not met) | 24 of 24, 8 against 2,137 (smallest: 9 of 24, not met) | `test-target-prefetch-chain`, `-small` |
| lines read twice: 60-cycle decode stall at 20 points of the second pass of the 256 KiB loop (2,500 cycles before to 1,500 after), and the second pass at the smallest sizes with most blocks walked | none | none | none | `test-top-s4-reads`, `test-top-walk-reads-small` |
| translation requests held until the MMU takes them, slow MMU that samples at first valid | no change before acceptance | none in 15,502 held cycles | none | `test-top-xlate-hold` and every top-level run |
| mispredictions per 1,000 instructions, program branchy, default sizes (every run in `doc/verification.rst`) | | 74.27 | 45.02 | `test-top-branchy` |
| BPU rate on a one-block taken loop | 1 block / 2 cycles | 2.000 cycles per block | 2.000 cycles per block | `test-bpu`, `test-top-r9` |
| committed BTB misses (counter 16) against the back end's count of committed blocks pushed with the BTB-miss flag | equal | equal, 28 of 3,267 blocks (counter 8: 33) | equal, 28 of 3,267 blocks (counter 8: 34) | `test-top-branchy` and every `test-top-*` run |
| MSHR retirement after the last beat | <= 40 cycles | proved by k-induction at 4 and 8 MSHRs (at most 10 and 18 cycles), asserted in simulation at 24 | | `formal` |
| FTQ pointer order at depths 8 and 16 | holds | proved, unbounded | | `formal` |
| snoop answer within 12 cycles, 4 MSHRs and 4 PB lines | holds | proved, unbounded | | `formal` |
| one holder per line across array, PB and MSHRs | holds | bounded proof, depth 18 | | `formal` |
| no lookup hit after an invalidating snoop's CR handshake | holds | bounded proof, depth 17 | | `formal` |
| RTL lines / branches, cover points | >= 90% / >= 90%, all hit | Savona-IFU files 99.8% of 1,193 / 99.8% of 960, all of `rtl/` 99.9% of 1,438 / 99.3% of 1,204, 184 of 184 cover points | merged with the gshare build | `coverage` |
| mutants, 30 one-line faults | killed or proved equivalent, at most 2 waived | 28 killed, 2 waived with eqy proofs (M07, M25) | | `mutants` |
| worst setup slack before placement, slow corner, 333 MHz | >= 0 | +890.4 ps, TNS 0 (smallest build; see Synthesis) | +259.6 ps, TNS 0 (sav_bpu, smallest build) | `synth` |
| small netlist against the Spike stream of `test-top-branchy-small` | passes | passes, 27,011 cycles and 7,071 packets (the RTL run of the same seed: 26,935 and 7,079) | | `gate-test` |
| small netlist from X, control outputs known | every output known | none unknown over 639 edges (init-done after E515, 13 ARs, 16 packets, 2 snoops, 2 APB reads) | | `gate-x` |
| layout at WC and BC, smallest build | routed, no DRC, slack >= 0 | not met (see Layout) | not met | `pnr` |

### sav_tage

| figure | target | measured | make target |
|---|---|---|---|
| mispredictions at 32 IDs and 1,024 entries, against a model of the 16K-entry gshare on the same traces | lower on loop and long-correlation traces | loops 1.6 against 4.2, long correlation 13.2 against 28.0 per 1,000 branches (`tage_kernels` 41.3 against 67.6) | `test-tage-trace` |
| predictions and table writes against the reference model | no mismatch | none in 9 runs of 40,000 cycles at 32/1,024, 16/512 and 8/256, two with two resets in traffic and two with update bursts in every cycle that fill the queue | `test-tage-random` |
| training updates dropped, a predict in every cycle (case `tr2`) | none | none; predict rate 0.650 at 32 IDs and 0.648 at 8 IDs | `test-tage-directed` |
| correct-path predictions with wrong paths up to the deepest restore | equal to a run without them | equal over 3,000 branches at 32 and 8 IDs (deepest restores 187 and 179 pushes) | `test-tage-wrong-path` |
| loop part on a loop of trip count 5, updates 6 and 40 cycles after the prediction | >= 8,000 of 20,000 branches | 10,311 and 9,218 | `test-tage-short-loop` |
| review rows TR1 to TR4, the flip, meeting rules, errors, first predict after init | each passes and is reached | 23 runs pass | `test-tage-directed` |
| init-done after reset release | 129 cycles | cycle 129 | `test-tage-directed` |
| folded-history invariant, restore exactness, loop counts across restores | proved | unbounded (k-induction) at 32 and 8 IDs, restore at full lengths with Slack 4 and at short lengths with Slack 40, loop counts at 4 and 8 IDs, and the loop property asserted in every simulation | `formal` |
| lines / branches of `rtl/tage/`, cover points | >= 90% / >= 90%, all hit | 100.0% of 245 / 97.5% of 244, cover points in the 184 above | `coverage` |
| mutants, 30 one-line faults | killed or proved equivalent, at most 2 waived | 28 killed, 2 proved equivalent by eqy at the three test builds and waived (M36, M37) | `mutants` |
| worst setup slack before placement, slow corner, 333 MHz | >= 0 | +237.8 ps, TNS 0 (32 IDs, 1,024 entries, 66,340 cells) | `synth UNIT=sav_tage` |
| layout at WC and BC | routed, no DRC, slack >= 0 | not laid out with the present RTL | `pnr UNIT=sav_tage` |

### Synthesis

Before placement only data pins are timed, with ideal clocks and no wires.

| build | cells | worst setup slack, TNS | make target |
|---|---|---|---|
| full-size default build, RTL before the present changes (not repeated) | 445,765 cells, 96,627 um2, 26 macros | +928.6 ps, 0 | `synth` |
| smallest build | 235,163 cells, 69,822.0 um2 | +890.4 ps, 0 | `synth UNIT=sav_top SIZES=small` |
| sav_bpu of the small TAGE build | 133,281 cells, 35,636.3 um2 | +259.6 ps, 0 | `synth UNIT=sav_bpu SIZES=small TAGE=1` |
| sav_tage, 32 IDs, 1,024 entries | 66,340 | +237.8 ps, 0 | `synth UNIT=sav_tage` |

### Layout

The design is far past 40,000 cells, so layout uses the smallest tested build (BTB 1,024,
FTQ 8, MSHRs 4, PB 4), one unit or part at a time, from the one config and SDC in `syn/`.
sav_csr, sav_pfe, sav_fetch, sav_ftq and sav_xlate_arb are laid out whole, and sav_bpu and
sav_icache by their parts (`doc/implementation.rst`). Each part's ports are timed from its
own clock as it reaches its flops, with 100 ps of each crossing left to the route, a
driving cell and a load on every port and 30 ps of setup uncertainty
(`doc/interface.rst`, Timing between laid-out parts).

**The layout sign-off is not met, and the block is not a release.** The table holds runs of
the present RTL, each `make pnr UNIT=<part> SIZES=small` (`TAGE=1` for the TAGE build)
followed by its `pnr-check`, under the present constraints or under earlier ones that
differ only in crossings that give the part more time, except the run marked (1).
Misses and parts without a result are listed under Known issues. ECO scripts: none are in
the tree.

| part | corner | routed, DRC | setup WNS / TNS | hold WNS | insertion delay at WC (line) |
|---|---|---|---|---|---|
| sav_csr | WC | yes, 0 | +129.4 / 0.0 ps | +30.2 ps | 128.5 ps (128) |
| sav_csr | BC | yes, 0 | +231.1 / 0.0 ps | +15.0 ps |  |
| sav_pfe | WC | yes, 0 | +23.1 / 0.0 ps | +56.1 ps | 132.1 ps (130) |
| sav_pfe | BC | yes, 0 | +104.5 / 0.0 ps | +9.3 ps |  |
| sav_ftq | WC | yes, 0 | +30.6 / 0.0 ps | +56.6 ps | 171.5 ps (172) |
| sav_ftq | BC | yes, 0 | +343.5 / 0.0 ps | +22.6 ps |  |
| sav_xlate_arb | WC | yes, 0 | +5.9 / 0.0 ps | +7.8 ps | 140.1 ps (142) |
| sav_xlate_arb | BC | yes, 0 | +80.1 / 0.0 ps | +3.6 ps |  |
| sav_fetch | WC | yes, 0 | +15.9 / 0.0 ps | +34.0 ps | 201.2 ps (200) |
| sav_fetch | BC | yes, 0 | +327.2 / 0.0 ps | +12.4 ps |  |
| sav_btb | WC | yes, 0 | +69.9 / 0.0 ps | +81.5 ps | 375.1 ps (420) |
| sav_btb | BC | yes, 0 | +271.6 / 0.0 ps | **-4.5** ps (TNS -12.5 ps) |  |
| sav_bpu_walk | WC | yes, 0 | +178.1 / 0.0 ps | +44.4 ps | 164.7 ps (164) |
| sav_bpu_walk | BC | yes, 0 | +383.6 / 0.0 ps | +12.5 ps |  |
| sav_bpu_ras | WC | yes, 0 | +10.0 / 0.0 ps | +60.6 ps | 169.4 ps (168) |
| sav_bpu_ras | BC | yes, 0 | +318.2 / 0.0 ps | +5.9 ps |  |
| sav_bpu_pred | WC | yes, 0 | +73.0 / 0.0 ps | +7.8 ps | 175.7 ps (150) |
| sav_bpu_pred | BC | yes, 0 | +140.0 / 0.0 ps | +3.6 ps |  |
| sav_bpu_pred, TAGE build | WC | yes, 0 | +10.4 / 0.0 ps | +7.8 ps | 113.0 ps (150) |
| sav_bpu_pred, TAGE build | BC | yes, 0 | +140.7 / 0.0 ps | +3.6 ps |  |
| sav_bpu_train | WC | yes, 0 | +384.0 / 0.0 ps | +66.0 ps | 132.4 ps (133) |
| sav_bpu_train | BC | yes, 0 | +463.8 / 0.0 ps | +13.4 ps |  |
| sav_icache_arrays | WC, BC | not laid out again: missed in two attempts (see known issues) | | | |
| sav_icache_fetchq | WC | yes, 0 | +7.8 / 0.0 ps | +48.0 ps | 187.7 ps (200) |
| sav_icache_fetchq | BC | yes, 0 | +238.1 / 0.0 ps | +10.2 ps |  |
| sav_icache_fill | WC | yes, 0 | +8.9 / 0.0 ps | +7.8 ps | 92.6 ps (90) |
| sav_icache_fill | BC | yes, 0 | +111.1 / 0.0 ps | +3.6 ps |  |
| sav_icache_lookup | WC | yes, 0 | +4.1 / 0.0 ps | +48.5 ps | 114.5 ps (111) |
| sav_icache_lookup | BC | yes, 0 | +86.7 / 0.0 ps | +11.2 ps |  |
| sav_icache_move | WC | yes, 0 | +3.0 / 0.0 ps | +84.8 ps | no clock sinks |
| sav_icache_move | BC | yes, 0 | +55.3 / 0.0 ps | +41.0 ps |  |
| sav_icache_mshr | WC | yes, 0 | +6.7 / 0.0 ps | +39.6 ps | 168.4 ps (180) |
| sav_icache_mshr | BC | yes, 0 | +220.6 / 0.0 ps | +12.8 ps |  |
| sav_icache_pb | WC | yes, 0 | **-1.0** / -1.2 ps | +39.5 ps | 165.4 ps (180) |
| sav_icache_pb | BC | yes, 0 | +181.0 / 0.0 ps | +15.3 ps |  |
| sav_icache_snoop | WC | yes, 0 | +366.2 / 0.0 ps | +43.5 ps | 77.9 ps (77) |
| sav_icache_snoop | BC | yes, 0 | +467.0 / 0.0 ps | +15.8 ps |  |
| sav_icache_walk (1) | WC | yes, 0 | +62.8 / 0.0 ps | +70.7 ps | 116.5 ps (118) |
| sav_icache_walk (1) | BC | yes, 0 | +307.7 / 0.0 ps | +18.2 ps |  |

(1) laid out with its line data from the lookup at 2.4 ns instead of 2.45 ns and not laid
out again.

## Known issues

Every test of `make test` passes and gates except those of `KNOWN_ISSUE_TESTS`, which run
and report without gating. Notes on narrow test cases are in `doc/verification.rst`.

- `test-target-block-rate-long` and its TAGE twin fail: blocks of 30 to 34 bytes reach decode
  at 28.15 bytes per cycle against a floor of 29.94 (97% of 30.87), because fetch takes one
  FTQ block per cycle, so a block that lies wholly in a chunk already requested costs a cycle
  with no chunk request, and a probe that has waited 8 tag reads takes the lookup slot from
  fetch (6.5% of the cycles).
- `test-target-prefetch-chain-small` and its TAGE twin fail: with 4 MSHRs, fetch's demand
  misses hold every MSHR once the BTB is warm, the L1-I holds the probe port while fetch
  waits for one, and prefetches are issued in 10 of 24 windows, with 1,093 demand misses
  against 1,112 with prefetch off. The default build meets the same test.
- No test makes the L1-I's read pointer take a step longer than FtqDepth - 2 blocks, which
  needs that many blocks in one chunk behind a waiting request, so its step limit (two lines
  of `sav_icache_lookup`) is not covered.
- PB data (16 x 512 bits) and MSHR line buffers (24 x 512 bits) stay in flops above the
  4,096-bit limit, because each needs two line reads and a write in the cycle of the address.
- MSHR retirement is proved at 4 and 8 MSHRs only, and the one-holder and no-hit proofs are
  bounded (depths 18 and 17), because their unbounded runs did not finish in 5 minutes.
- With 32 translations, fetch misses on about four lines at the start of each new page,
  because the re-scanned prefetches start only once fetch has translated the page.
- A page dropped by a throttled prefetch during a walk is remembered with the block at the
  prefetch pointer, so it can be released before fetch reaches it, and it is remembered
  again only when the scan reaches the walked block (found by reasoning, not tested).
- The gshare build has no test of a synchronized reset that starts low before the first
  clock edge, because only the TAGE twin checks it (seeds 1 to 60 pass outside `make test`).
- A branch that straddles the end of the fourth walked line is folded into the sequential
  entry, so its first execution mispredicts.
- A flush of the FTQ tail while the FTQ is full restores the RAS from the tail's slot, which
  still holds the checkpoint of the oldest block, so later returns can mispredict (found by
  reasoning, not tested, costs accuracy only).
- No test builds a flush of the B2 block with a full FTQ in the cycle of a commit update, so
  that case of the TAGE-build restore rule rests on reasoning.
- In the TAGE build a BTB hit on an aliased entry can push a not-taken bit for a conditional
  the block does not hold, which costs accuracy only and is counted by the history checker.
- A restore of an ID that once fell more than S pushes behind is not detected, because the
  specification states it as a rule on the user of sav_tage.
- The per-ID push depths of sav_tage are asserted at every restore in simulation but not
  proved, because the restore proof takes the depth as a free input.
- sav_tage synthesized alone times every port at 1.5 ns, so its TAGE-build input times (late
  PC at 1.75 ns, push valid at 1.95 ns) are checked only by `make synth UNIT=sav_bpu TAGE=1`.
- Neither Verilator nor slang warns about a constant index past the end of a packed array,
  which Verilator wraps and synthesis drops (the cause of the M37 waiver).
- The layout sign-off is not met (see Layout and `doc/implementation.rst`), each miss below
  measured by `make pnr UNIT=<part> SIZES=small`:
  - sav_btb misses hold at BC by 4.5 ps (TNS -12.5 ps) on the address pins of a way macro,
    from the set counter of the initialization sweep, whose clock arrives about 60 ps before
    the macro's; first run, and no machine time was left for a second (130 minutes, 18 GB).
  - sav_icache_pb misses setup at WC by 1.0 ps (TNS -1.2 ps) after two attempts, on the
    fill's read of its line buffer (slot at 0.6 ns, 512-bit read mux, data at 1.2 ns); the first
    attempt missed by 6.1 ps on the lookup's read, whose data then crossed at 2.03 ns.
  - sav_icache_arrays missed in two attempts: timed from a flop, it met setup after clock-tree
    synthesis (+0.5 ps) but 19,613 hold buffers on its macro inputs left global routing with
    overflow; timed from a macro clock pin, it missed setup by 136.8 ps after clock-tree
    synthesis on the macro write data.
  - sav_icache_walk was not laid out again after its line data from the lookup moved from
    2.4 to 2.45 ns.
  - sav_tage has no layout by parts, because its parts have no port times yet, and the 20
    cells of sav_icache that no part holds are in no layout.
- The full-size build was not synthesized again after the present changes, for want of
  machine time (the smallest build, sav_bpu of the small TAGE build and sav_tage were).
- `duplicates` on the tree lists 628 pairs of six or more like lines, most of them in the
  testbenches and Murphi models; none was folded in this round.
- In the coverage build, whose testbench draws other random values from the same seeds,
  `test-corner-merge-beats` and its TAGE twin join no prefetch MSHR between R beats and fail
  their reach check; they gate in `make test` and run without gating in `make coverage`.

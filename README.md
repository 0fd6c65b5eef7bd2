# Savona-IFU

Savona-IFU is the decoupled instruction-delivery front end of an RV64GC server core. A
basic-block predictor runs ahead of fetch and fills a fetch target queue, fetch reads the
queue and delivers up to 32 bytes of 16-bit parcels per cycle to decode, and a coherent
64 KiB L1 instruction cache fetches misses over an AMBA ACE master.

```
                 redirect, commit update
   back end ─────────────┬──────────────────────────────┐
                         v                              v
   ┌─────────────────────────────┐  push  ┌───────────────────────┐
   │ sav_bpu                     │───────>│ sav_ftq               │
   │  B0-B2, gshare, RAS, walk   │        │  32 blocks, commit,   │
   │  ┌─────────┐ ┌───────────┐  │        │  fetch, prefetch and  │
   │  │ sav_btb │ │ sav_predec│  │        │  tail pointers        │
   │  └─────────┘ └───────────┘  │        └──────┬─────────┬──────┘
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

- Basic-block BTB of 4,096 entries (4-way, 1,024 to 4,096), in-page targets stored as
  offsets with a 256-entry far-target table, a 32-entry prefetch FIFO searched beside the
  ways, and one write queue for installs, promotions and training.
- A 16K-entry gshare table on 1R1W macros and a 32-entry RAS with checkpoints, one block per
  cycle on fall-through blocks and one every second cycle after a predicted-taken branch.
- Probe walks on a BTB miss: the missing block is found by predecoding up to four L1-I lines,
  installed in the BTB, and the line's later branches go to the prefetch FIFO.
- 32-entry fetch target queue (8 to 32) with one-cycle redirect flush, keeping or dropping
  the named block.
- Fetch with alignment and splicing across 32-byte, 64-byte and page boundaries, packets
  that join a block to its fall-through successor, fault packets, and a resteer when a stale
  BTB entry ends a block inside an instruction.
- 64 KiB 4-way physically indexed L1-I on ASAP7 macros with one shared lookup pipeline, 24
  MSHRs with line buffers (4 to 24), a 16-line prefetch buffer (4 to 16), ReadClean misses
  over ACE, snoops answered within 12 cycles, and fence.i.
- Fetch-directed prefetch from the FTQ, and throttled prefetch of 0 to 8 lines during a walk.
- APB registers for prefetch control, a sticky protocol-error status and 64-bit event
  counters, with a C header in `include/sav_ifu_regs.h`.

The specification of the ports and registers is `doc/interface.rst`, the review of the plan
is `doc/design_review.rst`, and the protocol models are described in
`doc/protocol_models.rst`.

## Build and test

The test command, which CI runs from `.ci/run`, is

```
make lint test elab mutants
```

- `make lint`: Verilator `-Wall` and slang on the default build and the smallest build
  (BTB 1,024, FTQ 8, MSHRs 4, PB 4), and the Verible format check.
- `make test`: self-checking unit and top-level tests on fixed seeds, with assertions on and
  every flop and RAM started from random values.
- `make elab`: Yosys reads the whole design and fails on any latch, combinational loop,
  undriven or multiply driven net.
- `make mutants`: the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a
  copy of the tree and run against its catching test.
- `make formal`: SymbiYosys proofs on the instruction cache and the FTQ at small sizes
  (outside CI, about 8 minutes).
- `make model`: the Murphi protocol models (outside CI, needs the apt package rumur, about
  5 minutes).
- `make synth`: synthesis of the full-size default build with the OpenROAD flow in
  `$FLOW_HOME` and OpenSTA at the slow corner (outside CI).

Tools: Verilator 5.052, slang, Yosys with read_slang, Verible, and the apt packages
gcc-riscv64-unknown-elf, binutils-riscv64-unknown-elf, picolibc-riscv64-unknown-elf and
device-tree-compiler. The instruction-set simulator is Spike, taken from the PyPI package
`spike`, which `make venv` installs under `build/`.

## Measured results

## Known issues

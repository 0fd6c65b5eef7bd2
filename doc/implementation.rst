Synthesis and layout
====================

Savona-IFU is built with the stock OpenROAD flow on ASAP7 at 333 MHz, one 3 ns core clock,
from the one config ``syn/config.mk`` and the one constraints file ``syn/constraints.sdc``.
Synthesis runs Yosys with the slang frontend and ``-noabc`` and keeps the hierarchy, so that
each unit and each laid-out part is timed at its own ports. ``make synth`` then times the
netlist in OpenSTA at the slow corner (``syn/sta.tcl``). Before placement only data pins are
timed, with ideal clocks and no wires, because the synchronized reset is not yet buffered.

Synthesis
---------

Full-size default build
^^^^^^^^^^^^^^^^^^^^^^^

``make synth`` of the default build took 17 minutes with layouts running beside it. This run
is of the RTL before the FTQ's BTB-miss flag, counter 16, the release rule of the prefetch
engine, the shared forwarding wrapper and the sav_tage changes.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - unit
     - cells
   * - sav_ftq
     - 74,899
   * - sav_icache (its parts)
     - 236,001
   * - sav_bpu (its parts)
     - 92,481
   * - sav_fetch
     - 27,158
   * - sav_csr
     - 6,619
   * - sav_pfe
     - 6,620
   * - sav_xlate_arb
     - 1,126
   * - whole design
     - 445,765 cells, 96,627 um2, 26 macros

The macros are eight fakeram7_256x256 (L1-I data), four fakeram7_2048x39 (BTB ways) and
fourteen fakeregfile_128x64 (L1-I tags, gshare and far-target table). The PB data and the
MSHR line buffers stay in flops inside ``sav_ram_2r1w`` (20 Kbit), because each needs two
reads and a write in the cycle of the address.

The worst setup slack is +928.6 ps with TNS 0, on a path inside sav_fetch from its head
pointer to its aligned PC.

Smallest build
^^^^^^^^^^^^^^

The smallest tested build (BTB 1,024, FTQ 8, MSHRs 4, PB 4) is the one that is laid out.
``make synth UNIT=sav_top SIZES=small`` of the present RTL gives a worst setup slack of
+890.4 ps with TNS 0, on the path inside sav_fetch from its head pointer to its aligned PC.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - unit
     - cells
   * - sav_pfe
     - 6,700
   * - sav_csr, with the reset synchronizer and the event merge
     - 7,214
   * - sav_ftq
     - 20,008
   * - sav_fetch
     - 30,061
   * - sav_bpu (its parts)
     - 68,072
   * - sav_icache (its parts)
     - 101,301
   * - sav_xlate_arb
     - 1,169
   * - whole design
     - 235,163 cells, 69,822.0 um2

The gate-level runs (``make gate-test`` and ``make gate-x``) use this netlist, and both pass on
the present RTL: 27,011 cycles and 7,071 packets, against 26,935 and 7,079 in the RTL run of
the same seed. The cycle count of the RTL run moves with the seed (26,935 to 27,130 over seeds
0 to 3), and the netlist starts its flops from other random values, so the two are not
expected to agree to the cycle. No control output is unknown over 639 edges from X.

TAGE build
^^^^^^^^^^

In the TAGE build sav_tage is a part of sav_bpu of its own, beside the B0 to B2 logic of
sav_bpu_pred, which then holds no gshare table. ``make synth UNIT=sav_bpu SIZES=small
TAGE=1`` of the present RTL gives a worst setup slack of +259.6 ps with TNS 0, 133,281 cells
and 35,636.3 um2. The path runs from the walk's state flop to its walk request valid, a
port of sav_bpu.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - part of sav_bpu, TAGE build
     - cells
   * - sav_tage
     - 66,371
   * - sav_btb
     - 34,166
   * - sav_bpu_walk
     - 15,098
   * - sav_bpu_ras
     - 10,529
   * - sav_bpu_pred
     - 3,603
   * - sav_bpu_train
     - 3,514
   * - sav_bpu
     - 133,281

sav_tage
^^^^^^^^

``make synth UNIT=sav_tage`` of the present RTL at the default size (32 IDs, 1,024 entries per
tagged table) gives 66,340 cells and 15,004.3 um2, and a worst setup slack of +411.3 ps with
TNS 0, from the update ID (a port at the half period) into the loop table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - part
     - cells
   * - sav_tage_hist
     - 10,777
   * - sav_tage_ids
     - 3,901
   * - sav_tage_loop
     - 17,190
   * - sav_tage_pred
     - 5,937
   * - sav_tage_tables
     - 9,964
   * - sav_tage_update
     - 18,336

The macros are eighteen fakeregfile_128x64 (tagged tables and base table), five
fakeregfile_64x64 (SC tables) and six fakeregfile_32x46 (per-ID records). A restore now
selects a per-ID depth kept up to date at each push, so the restore ID passes only a mux
before the back-shift, and the restore path has +537.6 ps (it was the worst path, +434.8 ps,
with the push-count subtract).

The full-size default build and the 8-ID build of sav_tage below were not synthesized
again after these changes.

At 8 IDs and 256 entries (``SIZES=small``) the block has 66,305 cells, more than at the
default size, because the per-ID records of 8 IDs sit in flops (sav_tage_update has 29,498
cells there).

Layout
------

Partition
^^^^^^^^^

About 30,000 cells route in an hour on our machines, and 60,000 cells take about 18 GB. The
design is far past that, so we lay out the smallest build one unit or part at a time:

- sav_csr, sav_pfe, sav_fetch, sav_ftq and sav_xlate_arb are laid out whole. sav_csr holds
  the reset synchronizer and merges the events of the units, so sav_top only connects them.
- sav_bpu is laid out by its parts and only connects them.
- sav_icache is laid out by its parts. It keeps 20 cells of its own (the packing of its
  events and status) that no part holds, so they are in no layout.
- sav_tage is laid out on its own, not as a part of sav_bpu.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - part
     - cells
     - contents
   * - sav_btb
     - 34,342
     - ways, far-target table, prefetch FIFO and write queue
   * - sav_bpu_walk
     - 14,742
     - probe walk with the predecoder
   * - sav_bpu_ras
     - 10,001
     - return address stack with its checkpoints
   * - sav_bpu_pred
     - 4,631
     - B0 to B2 pipeline with the gshare table, FTQ push and flush repair
   * - sav_bpu_train
     - 3,375
     - commit training of the direction predictor and the BTB
   * - sav_icache_arrays
     - 26,181
     - tag and data macros, valid and PLRU bits, tag compare
   * - sav_icache_fetchq
     - 23,774
     - in-order fetch response queue
   * - sav_icache_mshr
     - 15,157
     - MSHRs with a line buffer each
   * - sav_icache_pb
     - 15,112
     - prefetch buffer
   * - sav_icache_lookup
     - 10,475
     - shared lookup pipeline
   * - sav_icache_walk
     - 6,512
     - walk requests to the predecoder
   * - sav_icache_move
     - 1,833
     - line moves out of an MSHR or the PB
   * - sav_icache_fill
     - 1,038
     - ACE read master and MSHR retirement order
   * - sav_icache_snoop
     - 219
     - AC and CR channels

The cells of the sav_bpu parts are from ``make synth UNIT=sav_bpu SIZES=small`` and those of
the sav_icache parts from ``make synth UNIT=sav_icache SIZES=small``.

Port timing
^^^^^^^^^^^

A signal between two parts leaves a flop of its sender and is valid at 0.6 ns, or enters a
flop or a macro pin of its receiver through at most a mux or one compare and is needed by
2.4 ns. Signals that answer in their cycle have a line each with their time and reason, and
the interface specification lists them (section "Timing between laid-out parts"). Ports that
face the back end, decode, the MMU, ACE or APB keep the budgets of sav_top (600 ps in and
out). Every crossing gives 100 ps to the top-level route, half from each end, and the unit
reset 600 ps for its tree across the block, and a part with no flops takes none. Inputs
are driven by a BUFx4 repeater, outputs drive 4 fF, and the clock has 30 ps of setup
uncertainty, taken once on each path where it ends at a flop or macro. A hold uncertainty of
10 ps was tried first, and sav_icache_fill stopped at the buffer limit of its hold repair,
because each of its pass-through bits needed padding for it on top of the 50 ps that every
crossing holds. A port that no
line names stops the constraints, and no signal is timed bit by bit. The times of the exceptions divide the period between
sender and receiver in proportion to 1.3 times their synthesized delays plus 75 ps for port
buffers, from ``make synth`` of sav_top, sav_bpu (both builds) and sav_icache at the small
size.

Every time is measured from the clock as it reaches the sinks of the parts, because the
top-level tree balances the sinks of every part to one arrival. Each part's constraints
time its ports from the arrival of its own clock at one of its flops (the first flop of the
netlist's register list, SDC ``-reference_pin``), so the budgets follow the part's own tree
at both corners. Before clock-tree synthesis the clock carries the part's insertion delay as
an ideal latency, from one line per part in ``syn/constraints.sdc``. Each line names its
source, and ``make pnr-check`` fails a layout whose measured insertion delay (the mean of
the earliest and latest arrival at WC) is more than 50 ps from its line.

We first tried a virtual clock with the part's insertion delay as its source latency. On
sav_icache_snoop the tree takes 80 ps at WC and 35 ps at BC, so with one latency for both
corners every output missed hold at BC by about the difference (-4.5 ps there, and several
hundred picoseconds on parts with deep trees). One SDC serves both corners in this flow, so
the reference pin is the model that follows each corner.

The reference pin is one flop, so a path that starts or ends at a flop whose clock arrives
earlier or later than that flop loses the skew between the two. On sav_bpu_ras this was
4.7 ps of its BC hold (see Misses).

Under the previous table every port was timed from the ideal clock at the part's pin. It
ignored each part's own tree, which is why sav_btb and sav_icache_arrays missed in their
earlier runs: launched crossings missed setup, and inputs into flops needed hundreds of
picoseconds of hold padding. The L1-I data macro output now crosses at 1.0 ns (its 218 ps
read and the wire to the edge), and no part may use the PDK's hold buffers.

Cuts for the crossing rule
^^^^^^^^^^^^^^^^^^^^^^^^^^

To keep most crossings flop to flop, the L1-I registers fetch requests in a two-entry request
register and answers in a response register. It decides the fill force, the PB room and the
replay of the fetch queue from flops, and compares the request register with the PB and MSHR
line registers inside the lookup. The BTB registers the write of the BPU at its port, the RAS
keeps its top in a register, and the walk and the trainer send flop outputs. In the TAGE
build sav_tage hashes the BTB's fall-through on a late PC port beside the early candidate
start, and B1 selects between the finished row indices, so the BTB answer does not cross the
B0 select on its way to the tables.

The crossings that still answer in their cycle are:

- the use of the BTB answer in B1 and the next lookup of B0 (one block per cycle),
- the handshakes of B1 with the walk and the RAS,
- the second stage of the lookup, which decides the allocation, merge and macro enables of a
  line together with the PB and MSHR hits of the same line.

Part settings
^^^^^^^^^^^^^

The cache parts with the most pins per cell (sav_icache_arrays, fill, lookup, move and walk)
place their pins one track apart instead of two. sav_icache_arrays, lookup and move also run
at a lower utilization (25%, 30% and 20%), and sav_bpu_pred of the TAGE build at 20%, because
without the gshare macro it needs a larger die for its pins. sav_icache_lookup places its
clock pin first, in the middle of the bottom edge, and keeps every other pin 1 um from it
(``syn/clock_pin.tcl``). Placed among the others, on a 30% and on a 28% die, the clock pin
had signal pins one track away on M5, and detailed routing left two spacing violations
there in both runs.

Layout runs
^^^^^^^^^^^

Each run is ``make pnr UNIT=<part> SIZES=small`` (``TAGE=1`` for the TAGE build) with
``NUM_CORES=2`` on a copy of the committed tree, up to six side by side on 8 cores, so the
run times are long. The run time is the sum of the flow's stage times, and a run that the
operating system stopped in detailed routing was continued from its global route. The
README has the slack of each run. The table lists the runs that stand for the present RTL
and constraints; the notes below it say which were laid out under earlier crossing times.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - part
     - insertion delay at WC, mean (line)
     - run time
     - peak memory
   * - sav_csr
     - 128.5 ps (128)
     - 15:23.02
     - 3.2 GB
   * - sav_pfe
     - 132.1 ps (130)
     - 17:00
     - 3.1 GB
   * - sav_ftq
     - 171.5 ps (172)
     - 35:35.68
     - 6.5 GB
   * - sav_xlate_arb
     - 140.1 ps (142)
     - 3:29.52
     - 1.3 GB
   * - sav_fetch
     - 201.2 ps (200)
     - 63:24.50
     - 9.4 GB
   * - sav_btb
     - 375.1 ps (420)
     - 129:51.10
     - 18.0 GB
   * - sav_bpu_walk
     - 164.7 ps (164)
     - 33:43.63
     - 5.5 GB
   * - sav_bpu_ras
     - 169.4 ps (168)
     - 36:07.63
     - 4.4 GB
   * - sav_bpu_pred
     - 175.7 ps (150)
     - 16:14.44
     - 3.0 GB
   * - sav_bpu_pred, TAGE build
     - 113.0 ps (150)
     - 10:50.21
     - 2.5 GB
   * - sav_bpu_train
     - 132.4 ps (133)
     - 10:23.16
     - 5.1 GB
   * - sav_icache_fetchq
     - 187.7 ps (200)
     - 60:51
     - 8.3 GB
   * - sav_icache_fill
     - 92.6 ps (90)
     - 6:19.53
     - 2.4 GB
   * - sav_icache_lookup
     - 114.5 ps (111)
     - 37:53
     - 4.7 GB
   * - sav_icache_move
     - no clock sinks (0)
     - 3:31
     - 1.5 GB
   * - sav_icache_mshr
     - 168.4 ps (180)
     - 46:10
     - 5.5 GB
   * - sav_icache_pb
     - 165.4 ps (180)
     - 38:03
     - 5.6 GB
   * - sav_icache_snoop
     - 77.9 ps (77)
     - 2:36.74
     - 1.1 GB
   * - sav_icache_walk
     - 116.5 ps (118)
     - 32:09.62
     - 4.4 GB

The unread marks of the prefetch buffer now end at the L1-I's read pointer, and a walk's
lines go to the array. That changed the RTL of sav_pfe, sav_icache_lookup, sav_icache_mshr,
sav_icache_pb and sav_icache_move, and added the read pointer crossings
(``icache_pfe_read_id`` and ``lookup_(pb|mshr)_read_id``), flop outputs at 0.6 ns, and the
MSHR's array destination (``mshr_array``), an OR of two MSHR flags timed at 0.6 ns as well. Those five parts were laid out again, and
sav_icache_fetchq, which had no result, for the first time. The other parts kept their RTL
and crossing times, and their runs stand. sav_csr, sav_ftq, sav_xlate_arb, sav_bpu_walk,
sav_bpu_train, sav_icache_snoop and sav_icache_walk were laid out before the crossing
changes of the round before, on the same RTL. Of those changes, sav_xlate_arb and sav_ftq
see fetch's resteer valid 100 ps earlier, which only adds slack, and the others see none,
except sav_icache_walk, whose line data and error from the lookup arrive at 2.45 ns instead
of 2.4 ns. They enter its data and error flops through the three-way data select.
sav_icache_walk was not laid out again, so no layout shows that those paths keep positive
slack.

This round's runs:

- sav_pfe and sav_icache_fetchq met at the first run.
- sav_icache_move missed by 35.5 ps at WC while it ORed the MSHR's walk flag into the
  destination: the path from the fill's move valid (1.25 ns) to the array's write enable
  (1.35 ns) went through two gates. With the destination sent by the MSHR as one signal
  (``mshr_array``, the OR of its demand and walk flags) it met with +3.0 ps.
- sav_icache_lookup met timing (+4.1 ps at WC) in its third run. The first two, on a 30% and
  a 28% die, met timing (+4.1 and +9.3 ps) and left two M5 spacing violations at the clock
  pin (see Part settings).
- sav_icache_mshr missed twice on the read of its line buffer for the lookup, by 11.8 ps
  with the read data at 2.03 ns and by 12.2 ps at 2.08 ns, with the MSHR's array destination
  in a flop of its own. That flop held the OR of the demand and walk flags, and it made the
  L1-I's snoop proof pass its time limit, so the MSHR now sends the OR itself. Laid out with
  that change, it met with +6.7 ps.
- sav_icache_pb missed, see Misses.

sav_bpu_pred's insertion delay (175.7 ps in the gshare build, 113.0 ps in the TAGE build) is
within the 50 ps that a rerun waits for of its 150 ps line, so the line was not changed.

Misses
^^^^^^

sav_btb met setup at WC (+69.9 ps) and missed hold at BC by 4.5 ps (TNS -12.5 ps) on the
address pins of a way macro, driven by the set counter of the initialization sweep: the
macro's clock arrives about 60 ps after the counter's, and the macro asks 50 ps of hold. It
is the first run of sav_btb under these constraints. A second took more machine time than
was left (130 minutes and 18 GB for the first).

sav_icache_pb missed setup at WC in both runs of the present RTL, on the 512-bit read muxes of
its line buffer. The read index reaches every bit's mux gate through two or three levels of
buffers across the part, and from the input buffer to the mux gate's output it takes 285 to
390 ps. With the line reads for the lookup at 2.03 ns it missed by 6.1 ps (TNS -20.0 ps) from
the lookup's hit index (1.5 ns) to the read data. With those reads at 2.08 ns (the lookup met
with them) it missed by 1.0 ps (TNS -1.2 ps) on the fill's read, from its slot (0.6 ns) to
the read data at 1.2 ns. In the round before, it missed by 13.6 ps and 1.8 ps on its PB join
and PB hit. A select from the buffer's own line compares, one-hot and local, would take the
lookup's encode and crossing out of the read, but it was not built.

sav_icache_arrays missed in two attempts. Timed from a flop, it met setup after clock-tree
synthesis (+0.5 ps), but the hold repair placed 19,613 buffers on the macro inputs (the
fakeram macros need 50 ps of hold and their clock arrives about 50 ps after the reference
flop), and global routing did not clear its overflow in 70 minutes. Timed from a macro clock
pin, it missed setup by 136.8 ps on 3,480 endpoints after clock-tree synthesis, on the macro
write data, and was stopped. A flop stage in front of the macro inputs would remove both.

sav_tage has no layout. A whole layout of an earlier version at the default size did not
finish detailed routing in 90 minutes, with 15,093 DRC violations left and 22.7 GB of the
24 GB machine in use. It is to be laid out by parts (history, update, loop, and tables with
prediction), which needs the partition rule applied to the ports between them. sav_tage laid
out on its own times all its ports at the half period, because the front end that uses it
decides its budgets.

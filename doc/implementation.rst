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

``make synth`` of the default build took 17 minutes with layouts running beside it.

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
``make synth UNIT=sav_top SIZES=small`` took 9 minutes and gives a worst setup slack of
+1,007.8 ps with TNS 0.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - unit
     - cells
   * - sav_pfe
     - 6,619
   * - sav_csr, with the reset synchronizer and the event merge
     - 6,619
   * - sav_ftq
     - 19,929
   * - sav_fetch
     - 26,400
   * - sav_bpu (its parts)
     - 68,871
   * - sav_icache (its parts)
     - 101,028
   * - sav_xlate_arb
     - 1,126
   * - ties of the unused ACE write channels in sav_top
     - 638
   * - whole design
     - 231,230

The gate-level runs (``make gate-test`` and ``make gate-x``) use this netlist.

TAGE build
^^^^^^^^^^

In the TAGE build sav_tage is a part of sav_bpu of its own, beside the B0 to B2 logic of
sav_bpu_pred, which then holds no gshare table. ``make synth UNIT=sav_bpu SIZES=small
TAGE=1`` took 6 minutes and gives a worst setup slack of +106.7 ps with TNS 0. The path runs
from the translation ready (a unit input needed by 2.4 ns) into the registered lookup-ok flag
of the walk. The gshare build has +69.1 ps on the same path (``make synth UNIT=sav_bpu
SIZES=small``, 67,093 cells), and sav_bpu_walk meets timing on it in layout.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - part of sav_bpu, TAGE build
     - cells
   * - sav_tage
     - 65,881
   * - sav_btb
     - 34,488
   * - sav_bpu_walk
     - 14,805
   * - sav_bpu_ras
     - 10,001
   * - sav_bpu_pred
     - 3,568
   * - sav_bpu_train
     - 3,411
   * - sav_bpu
     - 132,154

sav_tage
^^^^^^^^

``make synth UNIT=sav_tage`` at the default size (32 IDs, 1,024 entries per tagged table)
took 3 minutes and gives 63,632 cells and 14,713.7 um2.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - part
     - cells
   * - sav_tage_hist
     - 11,637
   * - sav_tage_ids
     - 2,428
   * - sav_tage_loop
     - 14,691
   * - sav_tage_pred
     - 5,600
   * - sav_tage_tables
     - 9,994
   * - sav_tage_update
     - 19,048

The macros are eighteen fakeregfile_128x64 (tagged tables and base table), five
fakeregfile_64x64 (SC tables) and six fakeregfile_32x46 (per-ID records).

The worst path (+134.9 ps) takes the restore ID from a port at 1.5 ns through the push-count
mux, the depth subtract and the back-shift into the history refold. A per-ID depth kept up
to date at each push would leave only a mux behind the port.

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

Port timing of the results
^^^^^^^^^^^^^^^^^^^^^^^^^^

Every layout figure in the README was measured under the previous port-timing table. It timed
each port from the ideal clock at the pin of its part. A signal between two parts left a
flop of its sender and was valid at 0.6 ns, or entered a flop or a macro pin of its receiver
through at most a mux or one compare and was needed by 2.4 ns. Signals that answer in their
cycle had a line each with their time and reason, as listed in the interface specification
(section "Timing between laid-out parts"). Ports that face the back end, decode, the MMU, ACE
or APB kept the budgets of sav_top (600 ps in and out), and the minimum input delay was
50 ps. Both ends of a net took one time, a port that no line named stopped the constraints,
and no signal was timed bit by bit.

The times of the exceptions divide the period between sender and receiver in proportion to
1.3 times their synthesized delays plus 75 ps for port buffers, taken from ``make synth`` of
sav_top, sav_bpu (both builds) and sav_icache at the small size. Three were moved later
after their senders missed in layout: the far page of the BTB (0.9 ns), the MSHR and PB line
reads for the fill (1.1 ns), and the data macro enables and hit way of the lookup (1.75 and
1.85 ns). Their receivers (sav_bpu_pred, sav_icache_move and sav_icache_fetchq) were laid out
with the later times. The data macro enables go to sav_icache_arrays, which has no routed
result.

That table does not model the clock tree of each part, which reaches its flops and macros
hundreds of picoseconds after the clock pin. Launched crossings then miss setup, and inputs
into flops need hundreds of picoseconds of hold padding. This is the cause of the sav_btb
and sav_icache_arrays misses below. ``syn/constraints.sdc`` now times each part's ports
against a virtual clock whose source latency is the insertion delay of the part's own tree,
times the L1-I data macro output at 1.0 ns, and lets no part use hold buffers. The interface
specification gives the model in the same section. Its insertion delays are estimates until
each part is laid out under it, and ``make pnr-check`` fails a layout whose insertion delay
is more than 50 ps from its line. The figures in the README predate these constraints.

The table was checked in OpenSTA on the synthesized netlists of sav_bpu, sav_icache and
sav_top with scripts that are not part of the project. They listed every port of a
flop-output class whose paths start outside its part, every port of a flop-input class whose
paths end outside its part, and every net whose two ends have different times. The lists
were empty for those netlists. The PB join port of the lookup and the later times of the far
page, the line reads for the fill and the way outputs of the lookup came after those
netlists and were not checked that way.

Cuts for the crossing rule
^^^^^^^^^^^^^^^^^^^^^^^^^^

To keep most crossings flop to flop, the L1-I registers fetch requests in a two-entry request
register and answers in a response register. It decides the fill force, the PB room and the
replay of the fetch queue from flops, and compares the request register with the PB and MSHR
line registers inside the lookup. The BTB registers the write of the BPU at its port, the RAS
keeps its top in a register, and the walk and the trainer send flop outputs.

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
without the gshare macro it needs a larger die for its pins.

The runs in the README also let sav_bpu_pred, sav_icache_arrays, sav_icache_fetchq and
sav_icache_pb use the hold buffers of the PDK (HBxp67). Their inputs write table macros or
line stores, and padding them for hold from a minimum input delay of 50 ps took more plain
buffers than the repair allows. The present config no longer allows them.

Layout runs
^^^^^^^^^^^

Each run is ``make pnr UNIT=<part> SIZES=small`` with ``NUM_CORES=2``. Up to four ran side by
side on 8 cores with synthesis, simulation and CI beside them, so the run times are long.
Every routed figure is of the present RTL, and each run gave every port of its part the time
of the previous table, with one exception: sav_icache_mshr ran with its line reads for the
fill at 1.0 ns. With 1.1 ns, OpenSTA on its routed netlist gives +52.4 ps at WC on that
output.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - part
     - run time
     - peak memory
   * - sav_csr
     - 24 min
     - 3.1 GB
   * - sav_pfe
     - 28 min
     - 2.9 GB
   * - sav_ftq
     - 78 min
     - 6.9 GB
   * - sav_xlate_arb
     - 9 min
     - 1.3 GB
   * - sav_fetch
     - 83 min
     - 8.7 GB
   * - sav_bpu_walk
     - 44 min
     - 5.7 GB
   * - sav_bpu_pred
     - 28 min
     - 2.9 GB
   * - sav_bpu_pred, TAGE build
     - 19 min
     - 2.5 GB
   * - sav_bpu_train
     - 22 min
     - 2.1 GB
   * - sav_icache_fetchq
     - 86 min
     - 8.3 GB
   * - sav_icache_fill
     - 14 min
     - 2.1 GB
   * - sav_icache_lookup
     - 36 min
     - 4.6 GB
   * - sav_icache_move
     - 13 min
     - 1.5 GB
   * - sav_icache_mshr
     - 42 min
     - 5.7 GB
   * - sav_icache_pb
     - 49 min
     - 6.0 GB
   * - sav_icache_snoop
     - 4 min
     - 1.1 GB
   * - sav_icache_walk
     - 73 min
     - 6.3 GB

Misses
^^^^^^

sav_btb has no routed result. Its last run under the previous table was stopped in the hold
repair after clock-tree synthesis. Setup missed by 171.8 ps at WC on
``btb_bpu_lookup_ready_o``, a flop output at 0.6 ns behind a clock tree that reaches the flops
about 0.4 ns after the clock pin. The repair had placed 4,828 buffers and was still 308 ps
short on the write register at the BPU port, whose inputs arrive 50 ps after the clock pin.
An earlier run reached detailed routing and was killed by the operating system at 14.5 GB
beside two other layouts. Runs that allowed hold
buffers at 40% and 35% utilization stopped in detailed placement, with a clock buffer and
three buffers that found no legal site.

sav_icache_arrays has no routed result. After clock-tree synthesis it missed setup by
417.1 ps at WC (TNS -963,853 ps) on the data macro reads to ``arrays_data_o``, which the
previous table timed as a flop output at 0.6 ns. The macro clock arrives 656 ps after the
clock pin and the read takes 218 ps. The run was stopped after 75 minutes in global routing,
which had not removed its overflow after 30 extra iterations. The fetch queue, which
registers the data, had 1.9 ns of slack on it at 0.6 ns in its routed netlist.

sav_bpu_ras had not finished detailed routing when the figures were collected. It was at
+170.0 ps at WC after global routing.

sav_bpu_pred of the TAGE build routed with no DRC violation and missed setup by 284.8 ps at
WC (TNS -12,750.7 ps) and 188.6 ps at BC. The path takes the fall-through of the BTB
(1.75 ns) through the candidate mux to ``bpu_tage_predict_pc_o``, which the table needs by
1.65 ns. The candidate start has an earlier time than the BTB answer that it passes on, so
it must cross later, which leaves sav_tage less time to hash it.

sav_tage has no layout of the present RTL. A whole layout of an earlier version at the
default size did not finish detailed routing in 90 minutes, with 15,093 DRC violations left
and 22.7 GB of the 24 GB machine in use. It will be laid out by parts (history, update, loop,
and tables with prediction), which needs the partition rule applied to the ports between
them. sav_tage laid out on its own times all its ports at the half period, because the
front end that uses it decides its budgets.

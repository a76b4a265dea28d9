Bethel-RS Sign-off
==================

The block is synthesized, laid out and simulated as a netlist for IHP SG13G2
at 64 MHz. These steps run outside CI and are started by hand, because they
need the PDK under ``PDK_ROOT`` and take from minutes to hours. Every figure
below names the RTL or commit it was taken from and the command that measured
it.


Synthesis
---------

``make synth TOP=<unit>`` synthesizes one unit, or the whole design with the
default ``TOP=bth_top``, and times the netlist at the slow corner (1.08 V,
125 C) against the 15.625 ns clock of ``syn/constraints.sdc``. You find the
results in ``build/synth/<unit>/report.txt``. ``make synth-units`` runs every
unit, three at a time. Only data pins are timed at this step, because the
reset is buffered only during layout.

``bth_top``, ``bth_cmdq``, ``bth_ctx_resume``, ``bth_hdd`` and
``bth_sort_queue`` were synthesized from the RTL of this release, and
``bth_sel`` from RTL that is unchanged for it since. The other units were
synthesized from the RTL of commit bdc31cc, which differs from the release
for them only in the package's derived widths, whose values are the same at
full size, and in an elaboration check of ``bth_gmd``. Before the soft queue
kept its payload in RAM, ``bth_top`` was 538,030 cells, 63,853 flops, 36
macros and 10,956,608 um^2 at +4.146 ns (commit 3fea2d0). Its worst path now
ends at the write enable of the soft queue's payload RAM. The worst path of
``bth_hdd`` alone runs from its record valid input to its payload write
output, which at unit level gets both port budgets, and in ``bth_top`` runs
from a register. The worst path of ``bth_cmdq`` ends at ``o_stat_sent_tag``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - SRAM macros
     - Area (um^2)
     - Worst setup slack, slow (ns)
     - Command
   * - ``bth_top``
     - 474,709
     - 53,349
     - 48
     - 10,638,742
     - +2.303
     - ``make synth TOP=bth_top``
   * - ``bth_regs``
     - 6,070
     - 1,076
     - 0
     - 96,983
     - +5.670
     - ``make synth TOP=bth_regs``
   * - ``bth_cmdq``
     - 21,081
     - 4,838
     - 0
     - 427,174
     - +0.982
     - ``make synth TOP=bth_cmdq``
   * - ``bth_dma``
     - 52,655
     - 11,732
     - 0
     - 1,053,336
     - +2.195
     - ``make synth TOP=bth_dma``
   * - ``bth_enc``
     - 8,287
     - 638
     - 0
     - 111,835
     - +6.420
     - ``make synth TOP=bth_enc``
   * - ``bth_syn``
     - 9,435
     - 1,610
     - 0
     - 162,173
     - +6.445
     - ``make synth TOP=bth_syn``
   * - ``bth_hdd``
     - 62,149
     - 5,469
     - 0
     - 886,885
     - +1.753
     - ``make synth TOP=bth_hdd``
   * - ``bth_sort``
     - 10,494
     - 1,124
     - 0
     - 144,839
     - +8.351
     - ``make synth TOP=bth_sort``
   * - ``bth_sort_queue``
     - 5,062
     - 861
     - 12
     - 713,072
     - +3.256
     - ``make synth TOP=bth_sort_queue``
   * - ``bth_newt``
     - 42,855
     - 2,572
     - 4
     - 806,846
     - +6.318
     - ``make synth TOP=bth_newt``
   * - ``bth_gmd``
     - 172,663
     - 11,739
     - 12
     - 3,379,051
     - +6.183
     - ``make synth TOP=bth_gmd``
   * - ``bth_sel``
     - 53,938
     - 6,768
     - 16
     - 1,928,453
     - +4.277
     - ``make synth TOP=bth_sel``
   * - ``bth_ctx``
     - 15,289
     - 2,724
     - 3
     - 676,116
     - +6.144
     - ``make synth TOP=bth_ctx``
   * - ``bth_ctx_resume``
     - 23,641
     - 3,862
     - 1
     - 457,048
     - +5.706
     - ``make synth TOP=bth_ctx_resume``

``bth_top`` is flattened and optimized across the unit boundaries, so its
cell count is below the sum of the units. Note that ``bth_ctx_resume`` and
``bth_sort_queue`` are instantiated in ``bth_top`` beside ``bth_ctx`` and
``bth_sort``, so their figures are not part of those two units.

The submodules below were synthesized alone at full size from the RTL of
this release, to choose the layouts of the units that are too large to lay
out whole.

.. list-table::
   :header-rows: 1

   * - Submodule
     - Cells
     - Flops
     - SRAM macros
     - Area (um^2)
     - Worst setup slack, slow (ns)
     - Command
   * - ``bth_hdd_bm``
     - 22,815
     - 1,639
     - 0
     - 300,355
     - +2.619
     - ``make synth TOP=bth_hdd_bm``
   * - ``bth_hdd_chien``
     - 23,266
     - 1,709
     - 0
     - 327,584
     - +5.504
     - ``make synth TOP=bth_hdd_chien``
   * - ``bth_hdd_out``
     - 5,329
     - 1,060
     - 0
     - 103,588
     - +6.422
     - ``make synth TOP=bth_hdd_out``
   * - ``bth_hdd_resume``
     - 10,347
     - 1,019
     - 0
     - 143,252
     - +7.029
     - ``make synth TOP=bth_hdd_resume``
   * - ``bth_dma_rd``
     - 5,832
     - 1,643
     - 0
     - 138,793
     - +5.741
     - ``make synth TOP=bth_dma_rd``
   * - ``bth_sel_score``
     - 13,151
     - 2,319
     - 0
     - 221,225
     - +4.445
     - ``make synth TOP=bth_sel_score``
   * - ``bth_sel_fix``
     - 26,112
     - 2,373
     - 0
     - 366,449
     - +7.188
     - ``make synth TOP=bth_sel_fix``

Reduced size
~~~~~~~~~~~~

Add ``SIZE=reduced`` to ``make lint``, ``elab``, ``synth``, ``pnr`` or a unit
test to build with the ``BTH_REDUCED`` define of ``rtl/pkg/bth_pkg.sv``. It
sets 16 check symbols (``CHK_MAX``) on 16 lanes, 4 stream slots in the word
store and write bursts of at most 8 beats, and every size derived from these
follows. Results go to folders with a ``-reduced`` suffix, for example
``build/synth/bth_gmd-reduced`` and ``build/pnr/bth_gmd-reduced``. The reduced
size is a layout vehicle only.

The tail row of the soft engine holds exactly ``CHK_MAX`` lanes, so ``LANES``
must equal ``CHK_MAX``, and the build of ``bth_gmd`` stops otherwise. 16 is
the smallest value that leaves ``bth_sel`` two lanes per check group. The DMA
stream buffers keep their 128 bytes, because with 64 bytes
``make test-dma SIZE=reduced`` measured 0.469 input symbols per cycle against
its minimum of 0.95. A reduced build rejects descriptor mask bits at or above
bit 16, with ``MAL_MASK_NOT_HELD`` on a RELEASE and ``MAL_RESUME_MASK`` on a
RESUME. Its register file keeps the check count of a profile in 5 bits, so a
check count above 31 written to a profile is truncated rather than refused.

``make synth-units SIZE=reduced`` synthesizes the units and submodules of the
table below, and ``make synth-report SIZE=reduced`` tabulates them. Only the
``bth_sort_queue`` row was taken on the release RTL. The others were taken
before the changes of this release to ``bth_ctx_resume_build``,
``bth_hdd_resume``, ``bth_ws_reader`` and the payload path of ``bth_hdd``, so
the rows of ``bth_hdd`` and ``bth_sel`` differ on the release RTL, and
``bth_hdd`` is smaller by the header and syndrome copies of its stages.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - SRAM macros
     - Area (um^2)
     - Worst setup slack, slow (ns)
     - Command
   * - ``bth_dma``
     - 46,034
     - 9,775
     - 0
     - 894,835
     - +2.764
     - ``make synth TOP=bth_dma SIZE=reduced``
   * - ``bth_hdd``
     - 38,388
     - 3,977
     - 0
     - 562,273
     - +5.102
     - ``make synth TOP=bth_hdd SIZE=reduced``
   * - ``bth_sort_queue``
     - 3,363
     - 569
     - 7
     - not recorded
     - +3.796
     - ``make synth TOP=bth_sort_queue SIZE=reduced``
   * - ``bth_newt``
     - 20,126
     - 1,335
     - 2
     - 380,570
     - +6.292
     - ``make synth TOP=bth_newt SIZE=reduced``
   * - ``bth_gmd``
     - 87,128
     - 6,049
     - 6
     - 2,039,569
     - +6.621
     - ``make synth TOP=bth_gmd SIZE=reduced``
   * - ``bth_sel``
     - 50,518
     - 8,158
     - 2
     - 1,102,461
     - +4.369
     - ``make synth TOP=bth_sel SIZE=reduced``
   * - ``bth_dma_wr``
     - 10,616
     - 1,871
     - 0
     - 180,318
     - +5.062
     - ``make synth TOP=bth_dma_wr SIZE=reduced``
   * - ``bth_dma_pack``
     - 6,484
     - 1,378
     - 0
     - 126,206
     - +4.316
     - ``make synth TOP=bth_dma_pack SIZE=reduced``
   * - ``bth_gmd_tail``
     - 29,189
     - 1,593
     - 0
     - 368,348
     - +4.361
     - ``make synth TOP=bth_gmd_tail SIZE=reduced``
   * - ``bth_gmd_body``
     - 49,661
     - 2,342
     - 6
     - 1,500,826
     - +3.189
     - ``make synth TOP=bth_gmd_body SIZE=reduced``
   * - ``bth_gmd_body_step``
     - 15,903
     - 0
     - 0
     - 167,564
     - +3.201
     - ``make synth TOP=bth_gmd_body_step SIZE=reduced``
   * - ``bth_sel_fix``
     - 16,907
     - 1,380
     - 0
     - 228,128
     - +7.706
     - ``make synth TOP=bth_sel_fix SIZE=reduced``

The last six rows are submodules. ``bth_dma``, ``bth_gmd`` and ``bth_sel``
stay well above 30,000 cells at the reduced size, so their submodules are to
be laid out one by one. Most of ``bth_dma`` is in ``bth_dma_wr`` and the four
``bth_dma_pack`` instances (one of them outcome-only and smaller than the row
above). ``bth_gmd`` is mostly ``bth_gmd_tail`` and ``bth_gmd_body``, and two
``bth_gmd_body_step`` arrays, which hold no flops, make up most of the body.
``bth_sel`` shrinks little, because its candidate table and summary RAMs fall
to 4,096 bits or fewer, below which the RAM wrappers build flops instead of
an SRAM macro. Its largest submodule is ``bth_sel_fix``.

Of the unit tests, only ``make test-dma SIZE=reduced`` runs and passes at the
reduced size. The testbenches and vector generators of ``bth_sort``,
``bth_hdd``, ``bth_newt``, ``bth_gmd`` and ``bth_sel`` are written for 32
check symbols on 32 lanes, so their reduced builds stop on width warnings.


Layout
------

``make pnr PNR_TOP=<unit>`` takes one unit through the OpenROAD flow from
``syn/config.mk`` and ``syn/constraints.sdc``, with its work folder in
``build/pnr/<unit>``. Set the flow's ``NUM_CORES`` on the same command line
to give it more threads. Every unit is its own design, with its ports on the
die edge and the same budgets on every port (4.0 ns maximum input and output
delay, 0.5 ns minimum input delay and 0.3 ns minimum output delay). After the
final report the flow runs ``syn/final_checks.tcl``, which writes the worst
setup and hold slack of the slow and fast corners and the count of unrouted
signal nets.

The flow also sets a hold guard band of 0.8 ns at the clock pins of the SRAM
macros for the hold repairs of clock tree synthesis and global route, and
clears it before the final report, so sign-off uses the clock uncertainty of
``syn/constraints.sdc`` alone. Global route reserves more Metal2 capacity
than the platform default, to move wire up from Metal2. Both settings were
added after every layout run below, so none of the figures of this section
was taken with them.

``make pnr-report PNR_UNITS="<unit> ..."`` reads the figures of
``syn/final_checks.tcl``, the router's violation and antenna counts, the cell
count, area, utilization and run time of each listed unit, and prints the
tables below. A unit laid out at the reduced size is named ``<unit>:reduced``
in either list. Units named in ``PNR_UNFINISHED`` get the last stage their run
finished, the worst setup and hold slack of the last timed stage (clock tree
or global route) and the router's last violation count. The report fails on a
missing report or a line it cannot parse.

Laid out
~~~~~~~~

These units have every signal net routed, no violation left by the detailed
router, no antenna violation and positive setup and hold slack at both
corners. The cell count excludes fill cells and includes the buffers, clock
tree and diodes that the flow added. The units of the release RTL ran on two
threads each. ``bth_sort`` shared the machine with up to five other layout
runs and a ``.ci/run``, and the others with three or four layout runs, a
gate-level build and mutant runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Area (um^2)
     - Utilization
     - Setup slow (ns)
     - Setup fast (ns)
     - Hold slow (ns)
     - Hold fast (ns)
     - Unrouted nets
     - DRC
     - Antenna nets
     - Run time
     - Command
   * - ``bth_sort``
     - full
     - 14,908
     - 203,951
     - 44.3%
     - +5.591
     - +6.622
     - +0.391
     - +0.178
     - 0 of 15,266
     - 0
     - 0
     - 183 min
     - ``make pnr PNR_TOP=bth_sort``
   * - ``bth_syn``
     - full
     - 15,084
     - 224,617
     - 44.2%
     - +4.644
     - +6.255
     - +0.532
     - +0.164
     - 0 of 15,133
     - 0
     - 0
     - 115 min
     - ``make pnr PNR_TOP=bth_syn``
   * - ``bth_cmdq``
     - full
     - 29,080
     - 492,983
     - 47.2%
     - +1.104
     - +5.528
     - +0.607
     - +0.187
     - 0 of 30,043
     - 0
     - 0
     - 184 min
     - ``make pnr PNR_TOP=bth_cmdq``
   * - ``bth_enc``
     - full
     - 10,694
     - 138,444
     - 40.5%
     - +4.440
     - +7.072
     - +0.290
     - +0.178
     - 0 of 10,764
     - 0
     - 0
     - 53 min
     - ``make pnr PNR_TOP=bth_enc``
   * - ``bth_dma_wr``
     - reduced
     - 16,948
     - 256,034
     - 48.0%
     - +4.383
     - +6.113
     - +0.354
     - +0.178
     - 0 of 17,534
     - 0
     - 0
     - 88 min
     - ``make pnr PNR_TOP=bth_dma_wr SIZE=reduced``
   * - ``bth_regs``
     - full
     - 10,232
     - 150,143
     - 46.6%
     - +1.201
     - +6.395
     - +0.539
     - +0.192
     - 0 of 10,441
     - 0
     - 0
     - 147 min
     - ``make pnr PNR_TOP=bth_regs``

Every unit except ``bth_regs`` ran on the RTL of this release.
``bth_regs`` was laid out on the RTL from before the hard decision of a
RESUME, and its RTL has not changed since. Its work folder is not kept, so
``make pnr-report`` cannot print its row again without a new run.

``bth_dma_wr`` is the write engine of ``bth_dma``, with its bursts, status
records and their order, laid out alone at the reduced size. The rest of
``bth_dma`` has not been laid out. The cells that ``bth_cmdq`` and
``bth_dma_wr`` gain over synthesis include 4,429 and 2,261 hold buffers, which
the hold repair adds against the 0.2 ns margin of ``HOLD_SLACK_MARGIN``.

Routed with hold violations
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bth_ctx`` routed cleanly, with positive setup slack, but ends with negative
hold slack at 25 endpoints, the hold violation count of its final report.
Every one is an input of the SRAM macros in ``bth_ctx_store``, whose hold time
is 0.85 ns at the slow corner. The hold repair in global route left +0.20 ns
on those paths, and with the parasitics of the detailed route the data from
the row register of ``bth_ctx_store`` reaches the macro 0.39 ns too early.
The flow repairs hold only before detailed route. A larger hold margin at
the macro inputs than the 0.2 ns of ``HOLD_SLACK_MARGIN`` is the likely fix.
The flow now sets one with the hold guard band above, and no run of
``bth_ctx`` has used it yet.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Area (um^2)
     - Utilization
     - Setup slow (ns)
     - Setup fast (ns)
     - Hold slow (ns)
     - Hold fast (ns)
     - Unrouted nets
     - DRC
     - Antenna nets
     - Run time
     - Command
   * - ``bth_ctx``
     - full
     - 22,416
     - 776,835
     - 39.3%
     - +1.805
     - +5.639
     - -0.390
     - -0.156
     - 0 of 22,525
     - 0
     - 0
     - 179 min
     - ``make pnr PNR_TOP=bth_ctx``

Not finished
~~~~~~~~~~~~

These units did not finish in two attempts each. The last attempt of each was
stopped by hand so that the units nearer the end could have the machine.
``make pnr-report`` prints the table from the work folders with the default
``PNR_UNFINISHED`` of the Makefile. The slack is the worst setup and hold
slack over both corners at the last stage that times the design.

.. list-table::
   :header-rows: 1

   * - Unit
     - Last finished stage
     - Stopped by
     - Stage after it, time to its last log line
     - Router violations
     - Worst setup / hold slack (ns)
     - Time in finished stages
     - Command
   * - ``bth_ctx_resume``
     - 4_1_cts
     - not finished
     - 5_1_grt, 42 min
     - not reached
     - +0.793 / +0.200 (4_1_cts)
     - 34 min
     - ``make pnr PNR_TOP=bth_ctx_resume``
   * - ``bth_sort_queue`` (reduced)
     - 4_1_cts
     - not finished
     - 5_1_grt, 15 min
     - not reached
     - +2.826 / +0.200 (4_1_cts)
     - 29 min
     - ``make pnr PNR_TOP=bth_sort_queue SIZE=reduced``
   * - ``bth_newt`` (reduced)
     - 5_1_grt
     - not finished
     - 5_2_route, 42 min
     - iteration 0 not finished
     - +3.912 / +0.193 (5_1_grt)
     - 44 min
     - ``make pnr PNR_TOP=bth_newt SIZE=reduced``

``bth_ctx_resume`` ran first on the RTL before its request was pipelined
(+0.146 ns after the clock tree) and then on the release RTL, where it loses
most of its synthesis slack in placement, from +5.065 ns in ``make synth`` to
+0.793 ns after the clock tree. Both runs were stopped in global route while
it removed overflow, the second in the 18th of its 30 extra iterations.

An earlier full-size run of ``bth_sort_queue``, on the RTL before the RESUME
changes (8 entries, 12,731 cells), stopped in clock tree synthesis. Its hold
repair found 3,137 endpoints below the 0.2 ns margin, most of them entry
registers loaded straight from an input port with its 0.5 ns minimum input
delay, and reached the resizer's buffer limit after 2,946 hold buffers. On
the release RTL the unit has 24 entries and 64,917 cells, so it ran at the
reduced size, with 20 entries, where the hold repair passed. At the reduced
size Yosys infers the entry array as a memory, which is why ``syn/config.mk``
raises ``SYNTH_MEMORY_MAX_BITS``.

``bth_newt`` at the reduced size was stopped twice in the first iteration of
its detailed route.

Not laid out
~~~~~~~~~~~~

``bth_hdd``, ``bth_gmd`` and ``bth_sel`` have had no layout run at any size,
and ``bth_dma`` only its write half. Neither has ``bth_top`` as a whole. At
the reduced size ``bth_hdd`` is 38,388 cells, and ``bth_dma``, ``bth_gmd`` and
``bth_sel`` stay above 46,000 and are to be laid out by their submodules. At
the rate of the runs above, one and a half to three hours for 10,000 to
30,000 cells on two threads, each of these needs the machine to itself.

Run time
~~~~~~~~

Most of the run time is in routing. Pin access runs once in global route and
again in detailed route, and the detailed router needs five or six iterations
to reach zero violations. ``bth_cmdq`` went from 16,640 violations after the
first iteration to 8,193, 7,393, 743, 14 and 0. When the antenna check after
detailed route adds diodes, the detailed route runs again, pin access
included, twice for ``bth_cmdq`` and ``bth_ctx``. ``bth_syn`` took 115
minutes, 14 of them in global route and 95 in detailed route. Nearly all of
the violations of the first iterations are Metal2 spacing and shorts, while
Metal4 and Metal5 carry under 7% of the wire length. The Metal2 adjustment of
global route is aimed at them, and no run above has used it.


Gate-level runs
---------------

``make gl`` runs the netlist of ``make synth`` (``build/synth/bth_top/netlist.v``),
so run ``make synth`` first. It fails when the netlist is missing or older
than the RTL, or when the IHP SG13G2 cell models are not under ``PDK_ROOT``.
It runs three parts, which you can also run alone.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Make target
     - Run
   * - ``make gl-sram``
     - The SRAM macro models of ``dv/gl`` alone.
   * - ``make gl-reset``
     - The netlist from X in Icarus with the cell models of the PDK.
       ``i_rst_n`` is held low for the minimum of 8 cycles with every input
       idle. Every control output must then be known and at its reset value,
       and must stay known for 64 cycles.
   * - ``make gl-smoke``
     - ``top_smoke`` and three reset and Q-Channel tests with the top-level
       testbench, in Verilator, on a copy of the netlist that Yosys has
       flattened with the cell functions of the Liberty view. Set
       ``GL_TESTS`` to run other tests.

The test plan, section Gate-level runs, gives the benches and their checks.

``make gl`` passes on the netlist of commit 3fea2d0 (538,030 cells), whose
RTL differs from this release only in one comment. ``make gl-reset`` found
every control output at its reset value from the first reset edge on, and
without reset the same bench saw 459 unknown or wrong control outputs, as it
must. ``make gl-smoke`` passed ``top_smoke``, which ends at cycle 952, and the
three reset and Q-Channel tests. Earlier netlists (commit be25f07, 538,013
cells, and commit 14950e0, 540,803 cells) passed the same runs.

The first ``make gl`` takes 30 to 60 minutes. Most of it is the Verilator
build (1,316 to 2,418 s at ``-O1``, 11.5 GB, and 2,327 s on a loaded machine
for commit 3fea2d0) and the flattening (272 to 629 s). Once they are built,
``make gl`` takes about 4 minutes.

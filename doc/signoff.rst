Bethel-RS Sign-off
==================

The block is synthesized, laid out and simulated as a netlist for IHP SG13G2
at 64 MHz. These steps run outside CI and are started by hand, because they
need the PDK under ``PDK_ROOT`` and take from minutes to hours. Every figure
below names the RTL or commit it was taken from and the command that measured
it or, where no make target measured it, how it was taken.


Synthesis
---------

``make synth TOP=<unit>`` synthesizes one unit, or the whole design with the
default ``TOP=bth_top``, and times the netlist at the slow corner (1.08 V,
125 C) against the 15.625 ns clock of ``syn/constraints.sdc``. You find the
results in ``build/synth/<unit>/report.txt``. ``make synth-units`` runs every
unit, three at a time. Only data pins are timed at this step, because the
reset is buffered only during layout.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - SRAM macros
     - Area (um^2)
     - Worst setup slack, slow (ns)
     - RTL
     - Command
   * - ``bth_top``
     - 474,709
     - 53,349
     - 48
     - 10,638,742
     - +2.303
     - this release
     - ``make synth TOP=bth_top``
   * - ``bth_regs``
     - 6,070
     - 1,076
     - 0
     - 96,983
     - +5.670
     - bdc31cc
     - ``make synth TOP=bth_regs``
   * - ``bth_cmdq``
     - 21,081
     - 4,838
     - 0
     - 427,174
     - +0.982
     - this release
     - ``make synth TOP=bth_cmdq``
   * - ``bth_dma``
     - 52,655
     - 11,732
     - 0
     - 1,053,336
     - +2.195
     - bdc31cc
     - ``make synth TOP=bth_dma``
   * - ``bth_enc``
     - 8,287
     - 638
     - 0
     - 111,835
     - +6.420
     - bdc31cc
     - ``make synth TOP=bth_enc``
   * - ``bth_syn``
     - 9,435
     - 1,610
     - 0
     - 162,173
     - +6.445
     - bdc31cc
     - ``make synth TOP=bth_syn``
   * - ``bth_hdd``
     - 62,149
     - 5,469
     - 0
     - 886,885
     - +1.753
     - this release
     - ``make synth TOP=bth_hdd``
   * - ``bth_sort``
     - 10,494
     - 1,124
     - 0
     - 144,839
     - +8.351
     - bdc31cc
     - ``make synth TOP=bth_sort``
   * - ``bth_sort_queue``
     - 5,062
     - 861
     - 12
     - 713,072
     - +3.256
     - this release
     - ``make synth TOP=bth_sort_queue``
   * - ``bth_newt``
     - 42,855
     - 2,572
     - 4
     - 806,846
     - +6.318
     - bdc31cc
     - ``make synth TOP=bth_newt``
   * - ``bth_gmd``
     - 172,663
     - 11,739
     - 12
     - 3,379,051
     - +6.183
     - bdc31cc
     - ``make synth TOP=bth_gmd``
   * - ``bth_sel``
     - 53,938
     - 6,768
     - 16
     - 1,928,453
     - +4.277
     - 3418c9b
     - ``make synth TOP=bth_sel``
   * - ``bth_ctx``
     - 15,289
     - 2,724
     - 3
     - 676,116
     - +6.144
     - bdc31cc
     - ``make synth TOP=bth_ctx``
   * - ``bth_ctx_resume``
     - 23,641
     - 3,862
     - 1
     - 457,048
     - +5.706
     - this release
     - ``make synth TOP=bth_ctx_resume``

The RTL column gives the RTL that each unit was synthesized from. Commit
bdc31cc differs from the release for its units only in the package's derived
widths, whose values are the same at full size, and in an elaboration check of
``bth_gmd``. ``make synth`` of ``bth_top`` on commits 0781ce8 and bc6f95d gave
the same cells, flops, macros, area and slack as its row, in 1,198 s and 643 s,
each on a machine shared with two layouts. Before the soft queue kept its
payload in RAM (commit 3fea2d0), ``bth_top`` was 538,030 cells, 63,853 flops,
36 macros and 10,956,608 um^2 at +4.146 ns. On commit b6c719f, whose RTL
is that of the mends to ``bth_cmdq_status`` and ``bth_sel`` (commit 96b1bad)
at one soft engine, ``make synth TOP=bth_top`` gave 473,871 cells, 53,231 flops, 48
macros and 10,630,663 um^2 at +4.282 ns, in 856 s and 2.6 GB on a machine
shared with four test runs. Its worst path there runs from a payload macro
of the selection's queue in ``bth_sel`` to a register of its correction
unit (``head_z2_r`` of ``bth_sel_fix``). On commit daac830, which moved the
soft engine's gate enable and pass count into ``bth_soft_pass``, plain
``make synth`` gave 474,113 cells, 53,231 flops, 48 macros and
10,626,949 um^2 at +3.913 ns, in 38 minutes on a machine shared with two
layouts, with its worst path again from a queue macro of ``bth_sel``.

The worst path of ``bth_top`` ends at the read enable (``B_MEN``) of the soft
queue's payload RAM. The worst path of ``bth_hdd`` alone runs from its record
valid input to its payload write output, which at unit level gets both port
budgets, and in ``bth_top`` runs from a register. The worst path of
``bth_cmdq`` ends at ``o_stat_sent_tag``.

``bth_top`` is flattened and optimized across the unit boundaries, so its
cell count is below the sum of the units. Note that ``bth_ctx_resume`` and
``bth_sort_queue`` are instantiated in ``bth_top`` beside ``bth_ctx`` and
``bth_sort``, so their figures are not part of those two units.

The submodules below and ``bth_clock_gate``, the wrapper of the library
clock gate, were synthesized alone at full size from the RTL of this release.
The submodules serve to choose the layouts of the units that are too large to
lay out whole. Each is built with the default values of its parameters. These
are the values of its instance in the unit (of the three data packers for
``bth_dma_pack``), except that ``bth_dma_arb`` defaults to 4 requests where
its instances arbitrate between 3, 5 and 16, and ``bth_dma_bytebuf`` is
built as the buffer of 8-bit symbols and not as that of 4-bit reliabilities.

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
   * - ``bth_dma_bytebuf``
     - 4,107
     - 1,181
     - 0
     - 105,453
     - +8.128
     - ``make synth TOP=bth_dma_bytebuf``
   * - ``bth_dma_unpack``
     - 545
     - 137
     - 0
     - 10,410
     - +6.031
     - ``make synth TOP=bth_dma_unpack``
   * - ``bth_dma_pack``
     - 9,092
     - 1,963
     - 0
     - 174,796
     - +4.470
     - ``make synth TOP=bth_dma_pack``
   * - ``bth_dma_arb``
     - 24
     - 2
     - 0
     - 290
     - +6.691
     - ``make synth TOP=bth_dma_arb``
   * - ``bth_gmd_ctrl``
     - 941
     - 46
     - 0
     - 10,993
     - +3.684
     - ``make synth TOP=bth_gmd_ctrl``
   * - ``bth_gmd_script``
     - 10,301
     - 2,341
     - 0
     - 210,725
     - +5.433
     - ``make synth TOP=bth_gmd_script``
   * - ``bth_gmd_bank``
     - 9,125
     - 1,549
     - 12
     - 1,268,911
     - +5.915
     - ``make synth TOP=bth_gmd_bank``
   * - ``bth_sel_score``
     - 13,151
     - 2,319
     - 0
     - 221,225
     - +4.445
     - ``make synth TOP=bth_sel_score``
   * - ``bth_sel_summary``
     - 421
     - 20
     - 2
     - 105,802
     - +5.889
     - ``make synth TOP=bth_sel_summary``
   * - ``bth_sel_choose``
     - 6,103
     - 717
     - 0
     - 89,650
     - +8.300
     - ``make synth TOP=bth_sel_choose``
   * - ``bth_sel_fix``
     - 26,112
     - 2,373
     - 0
     - 366,449
     - +7.188
     - ``make synth TOP=bth_sel_fix``
   * - ``bth_clock_gate``
     - 1
     - 0
     - 0
     - 31
     - +3.411
     - ``make synth TOP=bth_clock_gate``

The worst path of ``bth_dma_rd``, ``bth_dma_unpack``, ``bth_dma_arb``,
``bth_gmd_ctrl`` and ``bth_gmd_script`` runs from an input port to an output
port, which at submodule level gets both port budgets of 4.0 ns. The worst
path of ``bth_clock_gate`` is the gated clock itself, timed from the falling
clock edge to its output port against the output budget, so its slack does
not describe a data path.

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

``make synth-units SIZE=reduced`` synthesizes the units of the table below
and the submodules ``bth_dma_wr``, ``bth_dma_pack``, ``bth_gmd_tail``,
``bth_gmd_body``, ``bth_gmd_body_step``, ``bth_sel_score``,
``bth_sel_choose`` and ``bth_sel_fix``, and
``make synth-report SIZE=reduced`` tabulates them. Their rows were taken on
commit 3418c9b, whose RTL is that of this release, in 146 s with three
syntheses at a time. The other submodules are synthesized one by one with
the command of their row, also on the release RTL. Before the changes of
this release to ``bth_ctx_resume_build``, ``bth_hdd_resume``,
``bth_ws_reader`` and the payload path of ``bth_hdd``, ``bth_hdd`` had 38,388
cells, 3,977 flops and 562,273 um^2 at +5.102 ns, because it kept header and
syndrome copies in its stages, and ``bth_sel`` had 50,518 cells.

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
     - 36,846
     - 3,487
     - 0
     - 527,818
     - +2.902
     - ``make synth TOP=bth_hdd SIZE=reduced``
   * - ``bth_sort_queue``
     - 3,363
     - 569
     - 7
     - 422,836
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
     - 50,256
     - 8,158
     - 2
     - 1,100,938
     - +4.295
     - ``make synth TOP=bth_sel SIZE=reduced``
   * - ``bth_dma_rd``
     - 5,269
     - 1,478
     - 0
     - 124,603
     - +5.728
     - ``make synth TOP=bth_dma_rd SIZE=reduced``
   * - ``bth_dma_unpack``
     - 436
     - 104
     - 0
     - 8,131
     - +6.028
     - ``make synth TOP=bth_dma_unpack SIZE=reduced``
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
   * - ``bth_gmd_script``
     - 4,678
     - 1,122
     - 0
     - 103,335
     - +5.204
     - ``make synth TOP=bth_gmd_script SIZE=reduced``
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
   * - ``bth_gmd_bank``
     - 4,302
     - 783
     - 6
     - 976,718
     - +4.645
     - ``make synth TOP=bth_gmd_bank SIZE=reduced``
   * - ``bth_sel_score``
     - 6,691
     - 1,071
     - 0
     - 109,169
     - +5.295
     - ``make synth TOP=bth_sel_score SIZE=reduced``
   * - ``bth_sel_summary``
     - 8,757
     - 2,260
     - 0
     - 181,395
     - +9.250
     - ``make synth TOP=bth_sel_summary SIZE=reduced``
   * - ``bth_sel_choose``
     - 3,074
     - 389
     - 0
     - 46,429
     - +8.386
     - ``make synth TOP=bth_sel_choose SIZE=reduced``
   * - ``bth_sel_fix``
     - 16,907
     - 1,380
     - 0
     - 228,128
     - +7.706
     - ``make synth TOP=bth_sel_fix SIZE=reduced``

The rows after ``bth_sel`` are submodules. ``bth_dma``, ``bth_gmd`` and
``bth_sel`` stay above 40,000 cells at the reduced size, so each is laid out
with its large submodules as blocks. Most of ``bth_dma`` is in ``bth_dma_wr``
and the four ``bth_dma_pack`` instances (one of them outcome-only and smaller
than its row). ``bth_gmd`` is mostly ``bth_gmd_tail`` and ``bth_gmd_body``, and
two ``bth_gmd_body_step`` arrays, which hold no flops, make up most of the
body. ``bth_sel`` shrinks little, because its candidate table and summary RAMs
fall to 4,096 bits or fewer, below which the RAM wrappers build flops instead
of an SRAM macro. ``bth_sel_summary``, for example, holds 2,260 flops in place
of its two macros. The largest submodule of ``bth_sel`` is ``bth_sel_fix``.
``bth_gmd_ctrl`` has no row, because its lane and check counts default to 32
and not to the package sizes, so it builds at full size when synthesized
alone with either setting.

Of the unit tests, ``make test-dma``, ``make test-hdd`` and ``make
test-newt`` run and pass at the reduced size. The testbenches and vector
generators of ``bth_sort``, ``bth_gmd`` and ``bth_sel`` are written for 32
check symbols on 32 lanes, and their generators refuse the ``--size reduced``
that ``SIZE=reduced`` passes them.


Layout
------

Plain ``make pnr`` lays out the block unit by unit, because ``bth_top`` has
474,113 cells in synthesis. It takes the 31 layouts of ``PNR_LAYOUTS`` in the
Makefile through the OpenROAD flow from ``syn/config.mk`` and
``syn/constraints.sdc``, two at a time (``PNR_JOBS``) with the cores shared out
between them (``PNR_CORES``). Each layout has its work folder in
``build/pnr/<unit>``, or ``build/pnr/<unit>-reduced`` at the reduced size, and
its output in ``pnr.log`` there. A child that a parent takes as a block is laid
out and abstracted before the parent starts. After the last layout,
``make pnr`` runs ``make pnr-report`` and fails unless every layout passes and
every module of ``rtl/bth.f`` other than ``bth_top`` and ``bth_soft`` sits in a
passing layout. These two join units. ``bth_soft`` holds only instances and
wiring, and ``bth_top`` holds besides these only the OR of the unit busy flags
and the force term of its clock gate. A layout of the set is kept on a second
``make pnr`` when it passes and is newer than every file of ``rtl`` and
``syn``, and any other is removed and run again.

``make pnr PNR_TOP=<unit>`` takes one unit, or one submodule of a unit. Add
``SIZE=reduced`` for the reduced size, and set the flow's ``NUM_CORES`` on the
same command line to give it more threads. Every unit is its own design, with
its ports on the die edge and the same budgets on every port (4.0 ns maximum
input and output delay, 0.5 ns minimum input delay and 0.3 ns minimum output
delay). After the final report the flow runs ``syn/final_checks.tcl``, which
writes the worst setup and hold slack of the slow and fast corners and the
count of unrouted signal nets, and ``make pnr-check`` then fails the run when
the layout misses.

A flat layout of the whole block, which plain ``make pnr`` ran until commit
0419c63, stopped in global route on that commit after 7.4 hours with
congestion (GRT-0116). The global router's table gave a total overflow of
99,568 while 17.68% of the routing resource of the die was in use.

A layout passes when every signal net is routed, the detailed router leaves
no violation, no net has an antenna violation, and setup and hold slack are
positive at both corners. Note that no foundry DRC deck and no LVS have been
run on the merged GDS of any layout. The DRC figure is the detailed router's
own count, and KLayout only merges the GDS at the end of the flow. Timing is
checked at the slow and fast corners only.

The settings below are part of ``syn/config.mk`` and depart from the
platform. None of them relaxes the clock, a port budget or a check.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Reason
   * - Core margin of 18.5 um instead of 17.5 um
     - At 17.5 um the outer power ring ends 1 um inside the die edge, and
       depending on how the core width rounds to the 0.48 um site grid, the
       Metal3 pads of its via stacks came within 0.395 um of the 0.72 um
       Metal3 pins on the right edge of ``bth_dma_pack``. Its detailed route
       stayed at 36 to 39 Metal3 spacing violations there (0.18 um against
       0.21 um) from the fourth to the twentieth iteration and was stopped
       in the 21st. 18.5 um leaves at least 1.4 um. The first ``bth_cmdq``
       run of this release stalled the same way at 87 violations on its
       right edge. Both pass with 18.5 um.
   * - Metal5 stripes over the SRAM macros (``syn/pdn.tcl``)
     - The macro supply rails are on Metal4, and the platform's grid has no
       stripes to join them to TopMetal1.
   * - Fill cells only, without the platform's decap cells
     - Decap cells break rule M1.b.
   * - Placement density 0.60, macro halo 30 um and hold slack margin
       0.2 ns, instead of 0.65, 40 um and 0 ns
     - The lower density leaves room for routing between cells, and the
       hold margin leaves room for the change from estimated to extracted
       parasitics. The halo dates from the first flow setup, and no reason
       was recorded for it.
   * - Hold guard band of 0.8 ns at the clock pins of the SRAM macros,
       set before clock tree synthesis and cleared before the final report
       (``syn/hold_guard_set.tcl`` through ``syn/cts_setup.tcl``, and
       ``syn/hold_guard_clear.tcl``)
     - The hold repairs of clock tree synthesis and global route see
       estimated parasitics. In an earlier ``bth_ctx`` run the extracted
       parasitics after detailed route took up to 0.59 ns of hold slack
       from the macro inputs (library hold time 0.85 ns at the slow
       corner), and 25 of them ended negative. Sign-off uses the clock
       uncertainty of ``syn/constraints.sdc`` alone.
   * - Global-route capacity reserved on Metal2 (35%), Metal3 (20%) and
       Metal4 and Metal5 (10%) instead of 5% on every layer, for every unit
       (``syn/fastroute.tcl``)
     - Nearly all violations of the first detailed-route iterations of
       earlier runs were Metal2 spacing and shorts, while Metal4 and Metal5
       carried under 7% of the wire.
   * - Hold repairs may add buffers up to 60% of the instances instead of
       20% (``syn/buffer_limit.tcl``, hooked in before clock tree synthesis
       through ``syn/cts_setup.tcl`` and again before global route)
     - A unit laid out alone has its inputs on the die edge with a 0.5 ns
       minimum input delay against an ideal clock, so a unit that registers
       wide inputs directly needs a delay buffer on nearly every input bit
       (1,957 hold endpoints in the 9,408 instances of ``bth_dma_pack``,
       whose first run stopped at the limit, on a commit and with figures
       that were not recorded).
   * - 20% core utilization for ``bth_sort_queue``, with signals routed up
       to TopMetal1 (``MAX_ROUTING_LAYER``) and TopMetal1 parasitics taken
       from the technology LEF (``syn/layer_rc.tcl``)
     - Its 12 payload macros of 703 by 75 um and their halos do not fit a core
       of 35%. Global route blocks Metal2 to Metal4 over each macro, so after
       ``repair_design`` buffered a net from a cell above a macro to a pin on
       its lower edge, the 3D maze router found no path in its search window
       and stopped with GRT-0183, with the reserved capacity and with the
       platform's alike. The platform gives no parasitics for TopMetal1, which
       would then count as an ideal wire. Global route and its repairs were
       replayed with TopMetal1 on the clock-tree database of the failed run and
       finished, at an estimated +0.097 ns setup and +0.203 ns hold slack. The
       command of that replay was not recorded. The full run that followed
       routed, but left three Metal5 shorts (see Earlier runs).
   * - Half the TopMetal1 tracks counted in global route where signals are
       routed up to TopMetal1 (``syn/fastroute.tcl``)
     - The TopMetal1 tracks lie 2.28 um apart, while two wires of minimum width
       need 3.28 um, so only every other track can carry a wire.
       ``bth_sel_summary`` and ``bth_sort_queue`` passed with it. Detailed
       route of ``bth_sort_queue`` went from 6,221 violations to none in six
       iterations, and again to none after the antenna repair.
   * - 12% core utilization for ``bth_sel_summary``, with signals routed up
       to TopMetal1 and TopMetal1 parasitics as for ``bth_sort_queue``
     - Its two summary macros of 784 by 64 um are wider than a core of 35%
       for its 421 cells, and floorplanning stopped. At 12% with routing up
       to Metal5, global route overflowed in 80 places over the macros.
   * - Setup repairs of ``bth_hdd`` aim 0.3 ns above zero
       (``SETUP_SLACK_MARGIN``)
     - Its record payload passes from input ports to output ports in one
       cycle, through the reset gating of the record select. The repair at
       global route left those paths at +0.005 ns, and the extracted
       parasitics after detailed route took them to -0.073 ns at the slow
       corner.
   * - Setup repairs of ``bth_sort_queue`` aim 1.0 ns above zero
       (``SETUP_SLACK_MARGIN``)
     - In its first run the read enable of the twelve payload macros, which
       ``i_sort_ready`` reaches after its 4.0 ns input budget, was repaired at
       global route from -0.638 ns to +0.008 ns, and the extracted parasitics
       after detailed route took the path to -0.367 ns at the slow corner. The
       margin also bounds the setup slack that the hold repair may use up. The
       second run, with a margin of 0.5 ns, passed, and its worst setup path
       at the slow corner ran from ``i_word_slot[1]`` into a payload macro
       through hold delay cells. The run on commit 3e97e74, after the RTL of
       the unit changed, ended at -0.001 ns at the slow corner on the path from
       ``i_sort_ready`` to a payload macro, through five hold delay cells, so
       the margin is now 1.0 ns.
   * - Signals of ``bth_gmd_bank`` routed up to TopMetal1, with TopMetal1
       parasitics taken from the technology LEF (``syn/layer_rc.tcl``)
     - It holds its body sets in twelve SRAM macros, over which global route
       blocks Metal2 to Metal4. The global routes of ``bth_sort_queue`` and
       ``bth_sel_summary`` stopped or overflowed over their macros until they
       routed up to TopMetal1. Its first run, at full size, was stopped by hand
       in global route while it removed overflow (see Earlier runs).
   * - 20% core utilization for ``bth_ctx_resume``, with its pins two tracks
       apart and kept off the bottom edge from 0 to 700 um and the left edge
       from 0 to 220 um (``PLACE_PINS_ARGS``), and its record RAM fixed in
       the lower left corner one halo inside the core, with a soft blockage
       over the halo (``syn/ctx_resume_macro.tcl``)
     - Placed one track apart in a core of 35%, its 3,043 ports crowded the
       bottom edge, where global route overflowed. At 20% with the pins two
       tracks apart, 711 ports still sat on the bottom edge under the RAM, and
       6,517 of the overflow of 6,521 lay below 710 um in x and 205 um in y. A
       run from floorplan to global route with the fixed RAM and the pin
       exclusions, whose command was not recorded, gave no overflow. The run on
       commit 0781ce8 passes with them. Its detailed route left 24,428, 11,874
       and 11,140 violations in the first three iterations, then 794, 48, 3 and
       none, and two more passes after the antenna repairs also ended with
       none.
   * - One site of cell padding on each side in global and detailed
       placement for ``bth_sel_fix``
     - It has the most cell pins of the units laid out (109,886), and about
       half of its cells abutted a neighbour, so its first detailed-route
       iteration left 21,875 violations, 80% of them Metal2 spacing and
       shorts. Its earlier run also had a gap of only 0.385 um at its right
       edge under the 17.5 um margin. The reduced layout with the padding
       passes, and no full-size run has used it.
   * - A fixed core of 100 by 100 um for ``bth_clock_gate``,
       ``bth_soft_pass`` and ``bth_soft_out`` (``DIE_AREA``, ``CORE_AREA``)
     - A core sized by utilization for their few cells is narrower than the
       power ring and a TopMetal1 stripe. The first runs of ``bth_soft_pass``
       and ``bth_soft_out`` stopped in the power grid (PDN-0185), with 48.96
       and 47.52 um of width for 40 um of TopMetal1 stripes.
   * - A fixed core of 2,921.5 by 1,791.5 um, fixed block positions and a
       60 um halo for ``bth_dma`` (``DIE_AREA``, ``CORE_AREA``,
       ``BTH_BLOCK_PLACEMENT``, ``MACRO_PLACE_HALO``)
     - Its five blocks must sit on the stripe pitch (see Hierarchical
       layouts below), which a core sized by utilization and the macro
       placer do not keep. A packer has 473 of its pins on its right edge.
       With the core 65 um right of the third packer, global route of the
       first run overflowed in 294 places in that channel, so the core was
       made 150 um wider, and the second run passed.
   * - A fixed core of 2,161.5 by 2,063.5 um, fixed block and RAM
       positions, a 60 um halo and signals routed up to TopMetal1 for
       ``bth_sel`` at the reduced size (``DIE_AREA``, ``CORE_AREA``,
       ``BTH_BLOCK_PLACEMENT``, ``BTH_SRAM_PLACEMENT`` with
       ``syn/sram_place.tcl``, ``MACRO_PLACE_HALO``, ``MAX_ROUTING_LAYER``,
       ``LAYER_PARASITICS_FILE``)
     - Its three blocks must sit on the stripe pitch and its two queue RAMs
       beside the correction unit that reads them. Blocks and RAMs cover
       the lower metals over about half the core, and the global routes of
       ``bth_sort_queue`` and ``bth_sel_summary`` finished only with
       TopMetal1. The first run, with the lower blocks 133 um above the
       core edge, overflowed in global route below them, where most of
       their pins are, so they stand above a band of 375 um, and the second
       run passed.
   * - Fixed cores and a 60 um halo for ``bth_gmd_body`` and ``bth_gmd``
       (``DIE_AREA``, ``CORE_AREA``, ``MACRO_PLACE_HALO``), fixed block
       positions in ``bth_gmd`` (``BTH_BLOCK_PLACEMENT``), the body's six
       RAMs at fixed positions (``BTH_SRAM_PLACEMENT`` with
       ``syn/sram_place.tcl``) and its signals routed up to Metal5
     - The blocks of ``bth_gmd`` must sit on the stripe pitch, as in
       ``bth_dma``. The body is a block of ``bth_gmd``, and the abstract of
       a block keeps TopMetal1 and TopMetal2 for its supply pins. Three runs
       of the body with its two steps as blocks failed (see Earlier runs),
       so the body is laid out flat with its RAMs in the upper half, as in
       the reduced ``bth_gmd_bank``, and that run passed.
   * - Six RAMs of the reduced ``bth_gmd_bank`` at fixed positions, in two
       columns of three with their pins facing down (``DIE_AREA``,
       ``CORE_AREA``, ``BTH_SRAM_PLACEMENT`` with ``syn/sram_place.tcl``,
       ``MACRO_PLACE_HALO``)
     - The macro placer stacked five of them 60 um apart with their pins at
       mixed ends, and global route of the first run overflowed in 179
       places in the channels at the pin ends. The second run passed.
   * - Inputs of ``bth_gmd_body_step`` on its left edge and outputs on its
       right edge (``PRE_IO_PLACEMENT_TCL`` with ``syn/step_pins.tcl``),
       at least one Metal3 track apart (``PLACE_PINS_ARGS``)
     - The body's second run, with the steps as blocks, did not converge
       in global route while the step's pins were spread over all four
       edges. The default spacing of two tracks leaves about 800 places on
       an edge for the 926 inputs. The body is now laid out flat, and the
       step's passing layout keeps these settings.

No reason was recorded for these settings, which date from the first flow
setup:

- ``SYNTH_ARGS = -noabc`` and the ``slang`` frontend (``SYNTH_HDL_FRONTEND``)
  in ``syn/config.mk``.
- ``TNS_END_PERCENT = 100`` in ``syn/config.mk``, which equals the flow's
  default.
- The Kogge-Stone adders and the list of cells not to use in
  ``syn/synth.tcl`` of ``make synth``. The list is the same as the
  platform's ``DONT_USE_CELLS``.
- The macro halo of 30 um (see the table).
- The core utilization of 35% (``CORE_UTILIZATION``) of every unit without
  a setting of its own.

The other variables of ``syn/config.mk`` name the unit, the platform, the
sources, the constraints and the views of the SRAM macros and blocks, or
carry a comment there that gives the reason.

``make pnr-report`` reads every layout of ``PNR_LAYOUTS`` in the Makefile
from its work folder and prints one table with a row per layout, finished or
not, and then, for every module of ``rtl/bth.f`` but ``bth_top``, the passing
layouts that contain it. It takes the module names of a layout from the
design that its synthesis read, less the children that the layout takes as
blocks. For a run that did not finish it gives the last finished stage, the
worst slack over both corners of the last stage that times the design and
the router's last violation count. It fails on a missing work folder, a
missing report or a line it cannot parse.

The work folders are not kept in git. The table under Layouts of this release
gives the figures of each layout with the commit of its run and its
``make pnr`` command.

Layouts of this release
~~~~~~~~~~~~~~~~~~~~~~~

Every run below used the current RTL and flow settings of its unit, and each
row holds the figures that ``make pnr-report`` printed from the run's work
folder. The Commit column gives the commit that the run was made on or, where
that was not recorded and the cell says row added, the commit that added the
row to this document. The work folders are not kept after their figures are
recorded here, so ``make pnr-report`` and ``make gl-layout`` need a layout run
again first. A passing row stays as long as neither the netlist of its unit
nor a flow setting that applies to it changes.

The rows of commits 0419c63, 3096e35, 3e97e74 and 8ed22f8 were run for this
change, because the RTL of their units changed, the units are new, or
``bth_gmd`` needs their work folders (the tail and the body). The runs of the
tail and the body started on commit 0419c63, and the later commits changed no
file that they read. For every earlier row, ``make synth TOP=<unit>`` (with
``SIZE=reduced`` where the row is reduced) was run at the row's commit and at
commit 0419c63 with the Makefile of 0419c63, and the netlists are the same. The
one exception is ``bth_dma_rd``, whose netlist lists 11 constant assignments of
output ports in another order. The flow variables of ``syn/config.mk`` were
also expanded for each unit at both commits, and no setting or hook that acts
on the unit changed. Where the Commit column says row added, the run itself was
made on an earlier commit that was not recorded. Synthesis in the flow was not
compared, and neither were the OpenROAD flow and the PDK, which are not in the
repository.

Every run used four threads, with at most two runs at a time. Every run with
a recorded commit used the settings above. For the five rows marked row added,
only the settings at the commit that added the row are known.

.. list-table::
   :header-rows: 1
   * - Layout
     - Size
     - Result
     - Cells
     - Utilization
     - Setup slow (ns)
     - Setup fast (ns)
     - Hold slow (ns)
     - Hold fast (ns)
     - Unrouted nets
     - DRC
     - Antenna nets
     - Run time
     - Commit
     - Command
   * - ``bth_regs``
     - full
     - pass
     - 10,031
     - 47.6%
     - +2.683
     - +6.615
     - +0.395
     - +0.194
     - 0 of 10,225
     - 0
     - 0
     - 28 min
     - 3e97e74
     - ``make pnr PNR_TOP=bth_regs``
   * - ``bth_ctx``
     - full
     - pass
     - 23,650
     - 39.7%
     - +1.866
     - +5.173
     - +0.534
     - +0.157
     - 0 of 23,781
     - 0
     - 0
     - 61 min
     - 3096e35
     - ``make pnr PNR_TOP=bth_ctx``
   * - ``bth_cmdq``
     - full
     - pass
     - 35,611
     - 47.5%
     - +1.729
     - +5.627
     - +0.586
     - +0.149
     - 0 of 36,486
     - 0
     - 0
     - 85 min
     - 96b1bad
     - ``make pnr PNR_TOP=bth_cmdq``
   * - ``bth_hdd``
     - reduced
     - pass
     - 48,030
     - 25.4%
     - +0.583
     - +4.656
     - +0.478
     - +0.139
     - 0 of 48,491
     - 0
     - 0
     - 154 min
     - 3096e35
     - ``make pnr PNR_TOP=bth_hdd SIZE=reduced``
   * - ``bth_clock_gate``
     - full
     - pass
     - 4
     - 0.5%
     - +3.299
     - +3.421
     - +0.445
     - +0.306
     - 0 of 7
     - 0
     - 0
     - 1 min
     - 83feb8e, row added
     - ``make pnr PNR_TOP=bth_clock_gate``
   * - ``bth_gmd_ctrl``
     - full
     - pass
     - 1,346
     - 39.4%
     - +3.661
     - +5.873
     - +0.400
     - +0.191
     - 0 of 1,418
     - 0
     - 0
     - 10 min
     - 83feb8e, row added
     - ``make pnr PNR_TOP=bth_gmd_ctrl``
   * - ``bth_dma_unpack``
     - full
     - pass
     - 1,422
     - 60.9%
     - +5.428
     - +6.590
     - +0.214
     - +0.200
     - 0 of 1,565
     - 0
     - 0
     - 3 min
     - 83feb8e, row added
     - ``make pnr PNR_TOP=bth_dma_unpack``
   * - ``bth_dma_rd``
     - full
     - pass
     - 11,166
     - 48.6%
     - +4.638
     - +6.258
     - +0.365
     - +0.176
     - 0 of 11,367
     - 0
     - 0
     - 36 min
     - f5dfafc
     - ``make pnr PNR_TOP=bth_dma_rd``
   * - ``bth_dma_bytebuf``
     - full
     - pass
     - 6,637
     - 44.4%
     - +5.072
     - +8.843
     - +0.319
     - +0.186
     - 0 of 6,653
     - 0
     - 0
     - 15 min
     - f5dfafc
     - ``make pnr PNR_TOP=bth_dma_bytebuf``
   * - ``bth_dma_pack``
     - full
     - pass
     - 11,795
     - 46.1%
     - +2.989
     - +6.683
     - +0.446
     - +0.168
     - 0 of 12,299
     - 0
     - 0
     - 31 min
     - f5dfafc
     - ``make pnr PNR_TOP=bth_dma_pack``
   * - ``bth_sel_summary``
     - full
     - pass
     - 1,901
     - 14.2%
     - +4.560
     - +8.745
     - +0.616
     - +0.193
     - 0 of 2,179
     - 0
     - 0
     - 12 min
     - 83feb8e, row added
     - ``make pnr PNR_TOP=bth_sel_summary``
   * - ``bth_sel_choose``
     - full
     - pass
     - 9,249
     - 39.1%
     - +6.134
     - +9.294
     - +0.261
     - +0.158
     - 0 of 10,105
     - 0
     - 0
     - 15 min
     - 17a41ca, row added
     - ``make pnr PNR_TOP=bth_sel_choose``
   * - ``bth_enc``
     - full
     - pass
     - 10,667
     - 40.2%
     - +4.080
     - +7.093
     - +0.292
     - +0.174
     - 0 of 10,738
     - 0
     - 0
     - 34 min
     - f5dfafc
     - ``make pnr PNR_TOP=bth_enc``
   * - ``bth_syn``
     - full
     - pass
     - 15,097
     - 44.1%
     - +4.818
     - +6.323
     - +0.532
     - +0.153
     - 0 of 15,139
     - 0
     - 0
     - 33 min
     - f5dfafc
     - ``make pnr PNR_TOP=bth_syn``
   * - ``bth_sort``
     - full
     - pass
     - 14,955
     - 44.1%
     - +5.695
     - +6.665
     - +0.327
     - +0.165
     - 0 of 15,300
     - 0
     - 0
     - 44 min
     - f5dfafc
     - ``make pnr PNR_TOP=bth_sort``
   * - ``bth_dma``
     - full
     - pass
     - 28,132
     - 57.6%
     - +0.391
     - +4.588
     - +0.574
     - +0.162
     - 0 of 29,235
     - 0
     - 0
     - 132 min
     - f5dfafc
     - ``make pnr PNR_TOP=bth_dma``
   * - ``bth_sort_queue``
     - full
     - pass
     - 10,860
     - 22.6%
     - +0.496
     - +5.658
     - +0.622
     - +0.190
     - 0 of 11,674
     - 0
     - 0
     - 30 min
     - 8ed22f8
     - ``make pnr PNR_TOP=bth_sort_queue``
   * - ``bth_ctx_resume``
     - full
     - pass
     - 38,618
     - 24.6%
     - +3.446
     - +6.168
     - +0.538
     - +0.167
     - 0 of 39,245
     - 0
     - 0
     - 114 min
     - 3096e35
     - ``make pnr PNR_TOP=bth_ctx_resume``
   * - ``bth_gmd_script``
     - full
     - pass
     - 14,419
     - 44.5%
     - +1.472
     - +5.023
     - +0.381
     - +0.330
     - 0 of 14,342
     - 0
     - 0
     - 37 min
     - 0781ce8
     - ``make pnr PNR_TOP=bth_gmd_script``
   * - ``bth_gmd_body_step``
     - reduced
     - pass
     - 19,451
     - 39.5%
     - +0.424
     - +4.600
     - +1.355
     - +0.963
     - 0 of 19,957
     - 0
     - 0
     - 44 min
     - ae8c782
     - ``make pnr PNR_TOP=bth_gmd_body_step SIZE=reduced``
   * - ``bth_gmd_tail``
     - reduced
     - pass
     - 39,371
     - 34.1%
     - +1.560
     - +5.334
     - +0.587
     - +0.173
     - 0 of 39,440
     - 0
     - 0
     - 106 min
     - 0419c63
     - ``make pnr PNR_TOP=bth_gmd_tail SIZE=reduced``
   * - ``bth_gmd_bank``
     - reduced
     - pass
     - 13,254
     - 40.2%
     - +2.404
     - +7.872
     - +0.612
     - +0.189
     - 0 of 14,343
     - 0
     - 0
     - 12 min
     - 3418c9b
     - ``make pnr PNR_TOP=bth_gmd_bank SIZE=reduced``
   * - ``bth_gmd_body``
     - reduced
     - pass
     - 62,896
     - 40.3%
     - +0.693
     - +4.688
     - +0.482
     - +0.149
     - 0 of 63,138
     - 0
     - 0
     - 197 min
     - 0419c63
     - ``make pnr PNR_TOP=bth_gmd_body SIZE=reduced``
   * - ``bth_sel``
     - reduced
     - pass
     - 41,119
     - 54.4%
     - +1.521
     - +4.968
     - +0.523
     - +0.178
     - 0 of 43,257
     - 0
     - 0
     - 124 min
     - 96b1bad
     - ``make pnr PNR_TOP=bth_sel SIZE=reduced``
   * - ``bth_sel_score``
     - reduced
     - pass
     - 11,582
     - 47.5%
     - +4.388
     - +6.183
     - +0.232
     - +0.169
     - 0 of 12,411
     - 0
     - 0
     - 33 min
     - 96b1bad
     - ``make pnr PNR_TOP=bth_sel_score SIZE=reduced``
   * - ``bth_sel_choose``
     - reduced
     - pass
     - 4,648
     - 39.8%
     - +7.193
     - +9.719
     - +0.248
     - +0.164
     - 0 of 5,085
     - 0
     - 0
     - 12 min
     - 96b1bad
     - ``make pnr PNR_TOP=bth_sel_choose SIZE=reduced``
   * - ``bth_sel_fix``
     - reduced
     - pass
     - 23,855
     - 39.8%
     - +5.567
     - +6.610
     - +0.404
     - +0.171
     - 0 of 24,599
     - 0
     - 0
     - 58 min
     - 96b1bad
     - ``make pnr PNR_TOP=bth_sel_fix SIZE=reduced``
   * - ``bth_soft_pass``
     - full
     - pass
     - 104
     - 12.7%
     - +6.260
     - +6.900
     - +0.422
     - +0.195
     - 0 of 127
     - 0
     - 0
     - 1 min
     - 3e97e74
     - ``make pnr PNR_TOP=bth_soft_pass``
   * - ``bth_soft_out``
     - full
     - pass
     - 33
     - 4.6%
     - +6.705
     - +7.080
     - +0.465
     - +0.354
     - 0 of 109
     - 0
     - 0
     - 1 min
     - 3e97e74
     - ``make pnr PNR_TOP=bth_soft_out``

The 29 layouts of this table pass. Plain ``make pnr`` also runs ``bth_newt``
and ``bth_gmd`` at the reduced size, which have no row here, so it fails.
The runs that came before them, and those that have not passed, are listed
under Earlier runs. The tail, body and ``bth_ctx_resume`` layouts of this
change gave the same cell counts and slacks as their earlier runs on commits
aa69d9f, 8051788 and 0781ce8. The three reduced
children of ``bth_sel`` passed first on commit ae8c782 and again on commit
bc6f95d, with the same figures, and were run a third time on commit 96b1bad,
whose RTL of these units is the same, because ``bth_sel`` needs their work
folders. ``bth_cmdq`` and ``bth_sel`` were laid out again on commit 96b1bad,
because their RTL changed (the quiescence term of a queue in ERROR and the
drain of an aborted pass). Their earlier passing layouts, on commits 83feb8e
and 4fe5524, had +0.531 and +0.959 ns of setup slack at the slow corner.

Modules and their layouts
~~~~~~~~~~~~~~~~~~~~~~~~~

The list joins the outputs of the second part of ``make pnr-report`` for the
passing layouts of the table above, as they were printed while each work
folder was kept.

- ``bth_sync``: ``bth_regs``
- ``bth_clock_gate``: ``bth_clock_gate``
- ``bth_fifo``: ``bth_cmdq``, ``bth_hdd:reduced``, ``bth_dma_rd``, ``bth_dma_pack``, ``bth_enc``, ``bth_syn``, ``bth_dma``, ``bth_sel:reduced``
- ``bth_ws_reader``: ``bth_hdd:reduced``, ``bth_sel:reduced``
- ``bth_ram_sp_macro``: ``bth_ctx``, ``bth_sel_summary``, ``bth_ctx_resume``, ``bth_sel:reduced``, ``bth_gmd_bank:reduced``, ``bth_gmd_body:reduced``
- ``bth_ram_sp``: ``bth_sel_summary``, ``bth_ctx_resume``, ``bth_sel:reduced``, ``bth_gmd_bank:reduced``, ``bth_gmd_body:reduced``
- ``bth_ram_sp_masked``: ``bth_ctx``
- ``bth_ram_tp_macro``: ``bth_sort_queue``
- ``bth_ram_tp``: ``bth_sort_queue``, ``bth_sel:reduced``
- ``bth_gf_mul``: ``bth_enc``, ``bth_sel_fix:reduced``
- ``bth_gf_inv``: ``bth_sel_fix:reduced``
- ``bth_synd_lanes``: ``bth_syn``, ``bth_ctx_resume``
- ``bth_regs_qch``: ``bth_regs``
- ``bth_regs``: ``bth_regs``
- ``bth_cmdq_fetch``: ``bth_cmdq``
- ``bth_cmdq_hold``: ``bth_cmdq``
- ``bth_cmdq_check``: ``bth_cmdq``
- ``bth_cmdq_tags``: ``bth_cmdq``
- ``bth_cmdq_status``: ``bth_cmdq``
- ``bth_cmdq``: ``bth_cmdq``
- ``bth_dma_arb``: ``bth_dma_rd``, ``bth_dma``
- ``bth_dma_bytebuf``: ``bth_dma_bytebuf``, ``bth_dma``
- ``bth_dma_rd``: ``bth_dma_rd``
- ``bth_dma_unpack``: ``bth_dma_unpack``, ``bth_dma``
- ``bth_dma_pack``: ``bth_dma_pack``, ``bth_dma``
- ``bth_dma_wr``: ``bth_dma``
- ``bth_dma``: ``bth_dma``
- ``bth_enc``: ``bth_enc``
- ``bth_ctx_store``: ``bth_ctx``
- ``bth_ctx_table``: ``bth_ctx``
- ``bth_ctx_resume_build``: ``bth_ctx_resume``
- ``bth_ctx_resume``: ``bth_ctx_resume``
- ``bth_ctx``: ``bth_ctx``
- ``bth_syn``: ``bth_syn``
- ``bth_hdd_resume``: ``bth_hdd:reduced``
- ``bth_hdd_bm``: ``bth_hdd:reduced``
- ``bth_hdd_chien``: ``bth_hdd:reduced``
- ``bth_hdd_out``: ``bth_hdd:reduced``
- ``bth_hdd``: ``bth_hdd:reduced``
- ``bth_sort``: ``bth_sort``
- ``bth_sort_queue``: ``bth_sort_queue``
- ``bth_newt``: none
- ``bth_gmd_ctrl``: ``bth_gmd_ctrl``, ``bth_gmd_tail:reduced``
- ``bth_gmd_tail``: ``bth_gmd_tail:reduced``
- ``bth_gmd_script``: ``bth_gmd_script``
- ``bth_gmd_body_step``: ``bth_gmd_body_step:reduced``, ``bth_gmd_body:reduced``
- ``bth_gmd_bank``: ``bth_gmd_bank:reduced``, ``bth_gmd_body:reduced``
- ``bth_gmd_body``: ``bth_gmd_body:reduced``
- ``bth_gmd``: none
- ``bth_sel_score``: ``bth_sel_score:reduced``
- ``bth_sel_summary``: ``bth_sel_summary``, ``bth_sel:reduced``
- ``bth_sel_choose``: ``bth_sel_choose``, ``bth_sel_choose:reduced``
- ``bth_sel_fix``: ``bth_sel_fix:reduced``
- ``bth_sel``: ``bth_sel:reduced``
- ``bth_soft_pass``: ``bth_soft_pass``
- ``bth_soft_out``: ``bth_soft_out``

``bth_gmd`` and ``bth_newt`` are the two modules marked none. The run of
``bth_gmd`` failed (see Hierarchical layouts), and the passing run of
``bth_newt`` on commit cc2ed7c had flow settings that have changed since (see
Earlier runs). ``bth_top`` and ``bth_soft``, which join units, are left out of
the list.

Hierarchical layouts
~~~~~~~~~~~~~~~~~~~~

A unit that stays above 40,000 cells is laid out with its large children as
hard blocks, except the reduced ``bth_gmd_body``, which passed only flat (see
below). Each child is laid out on its own, and the parent's layout holds
the glue and an abstract view of each child. The Makefile lists the children of
a parent in ``PNR_BLOCKS_<parent>``, and ``make pnr PNR_TOP=<parent>`` takes
them as blocks. Before that you lay out each child with
``make pnr PNR_TOP=<child>`` and then write its abstract with
``make pnr-abstract PNR_TOP=<child>``. The abstract is the child's LEF view and
a Liberty timing model of each corner, written into the child's results folder
by ``syn/block_abstract.tcl``, which times the layout at one corner at a time.
The flow's own ``generate_abstract`` step times both corners at once, and its
fast-corner models came out with the slow corner's clock-to-output delays. In
the fast-corner model that it wrote from a copy of the passing ``bth_dma_rd``
layout for the dry run of ``bth_dma`` below, ``o_hdr_valid`` at the smallest
load has a clock-to-output delay of 1.58 ns, where
``make pnr-abstract PNR_TOP=bth_dma_rd`` gives 0.68 ns.
``make pnr-abstract`` refuses a layout that has not finished, misses setup or
hold, or has unrouted nets, router violations or antenna violations.

The parent's ``make pnr`` stops with a message, before it runs anything, when
a child has no work folder, no finished layout, or no abstract newer than its
layout. It never lays out a child. At ``SIZE=reduced`` a child of
``REDUCED_UNITS`` comes from its reduced work folder and any other child from
its full one. Each child's abstract stays in the child's own work folder, so
every parent that takes the child reads the same views. The flow's ``BLOCKS``
feature is not used, because it expects every block in a folder of the
parent's work tree with a configuration of its own and builds a missing block
on the way.

``scripts/pnr_blocks.py`` elaborates the parent and each child with Verilator
and compares every parameter, local parameter and port type of each instance
of a child with those of the child's own layout. An instance that matches
becomes a block. An instance with other values is another variant of the
module and stays flat in the parent, and a child without a matching instance
stops the run. The parent's synthesis gives the matching instances the cell
of the child's timing model and drops their elaborated bodies, so only those
instances become blocks.

The blocks are placed at the positions of ``BTH_BLOCK_PLACEMENT`` in the
parent's block of ``syn/config.mk``. A child's supply pins are its own ring
and stripes on TopMetal1 and TopMetal2, and its abstract keeps no
obstruction on these two layers, because the child routes no signal there.
Every block corner must lie on a multiple of 75.6 um across and 151.2 um up,
where the child's stripes continue the parent's and its pins sit on the
parent's routing tracks. After the power grid is built,
``syn/block_pdn.tcl`` extends each parent stripe that ends beside a block
onto the stripe pin of its net, and the floorplan fails unless every supply
shape is connected.

A layout with blocks contains its own module and every module flattened into
it, but not the children laid out as blocks. ``make pnr-report`` counts a
child only through the child's own passing layout.

A layout with blocks can itself be a block of another parent. Its
``make pnr-abstract`` checks the abstracts of its own blocks as ``make pnr``
does and reads their timing models, so that its own model times the paths
through them. Its abstract shows nothing on TopMetal1 and TopMetal2 over its
inner blocks, whose stripes are not its pins. A parent that takes such a
block must therefore route its signals below TopMetal1, and
``syn/block_place.tcl`` stops the floorplan of one that routes higher.

``bth_dma`` at full size
^^^^^^^^^^^^^^^^^^^^^^^^

The instances of ``bth_dma`` and their parameters are listed below. The
reader, the buffer of 8-bit symbols and the three data packers are the
children laid out as blocks. The write engine is built with 4 packers in
``bth_dma`` and with the default of 3 in its own synthesis and layout, so it
stays flat. ``bth_dma_unpack`` is left flat, because its 545 cells would take
a block of 220 um square.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Parameters in ``bth_dma``
     - In the layout
   * - ``u_rd``
     - ``bth_dma_rd``
     - ``STREAM_BYTES`` 128, ``BURST_BEATS`` 8, as its own layout
     - Block
   * - ``u_src_buf``
     - ``bth_dma_bytebuf``
     - ``DEPTH`` 128, ``BYTE_W`` 8, as its own layout
     - Block
   * - ``u_rel_buf``
     - ``bth_dma_bytebuf``
     - ``DEPTH`` 128, ``BYTE_W`` 4
     - Flat
   * - ``u_unpack``
     - ``bth_dma_unpack``
     - none
     - Flat
   * - ``g_pack[0]`` to ``g_pack[2]``
     - ``bth_dma_pack``
     - ``BEAT_DEPTH`` 20, ``OUTCOME_ONLY`` 0, as its own layout
     - Block
   * - ``g_pack[3]``
     - ``bth_dma_pack``
     - ``BEAT_DEPTH`` 2, ``OUTCOME_ONLY`` 1
     - Flat
   * - ``u_wr``
     - ``bth_dma_wr``
     - ``NUM_PACKERS`` 4, ``BURST_LEN_W`` 4
     - Flat

``make pnr PNR_TOP=bth_dma PNR_STAGE=place NUM_CORES=1`` was run on the RTL
of this release. ``PNR_STAGE`` names the flow target to stop at, and
defaults to ``finish``. Its synthesis gave the glue 16,787 cells, 3,019 of
them flops, and 302,709 um^2 of cell area beside the five blocks. The packers
sit in a row along the bottom edge and the reader and symbol buffer above the
first two, so the glue gets the upper right corner and the channels between
the blocks. The halo of 60 um keeps cells off the blocks' edges.

.. list-table::
   :header-rows: 1

   * - Block
     - Size (um)
     - Lower left corner (um)
   * - ``g_pack[0].u_pack``
     - 759.675 by 759.675
     - 151.2, 151.2
   * - ``g_pack[1].u_pack``
     - 759.675 by 759.675
     - 1,058.4, 151.2
   * - ``g_pack[2].u_pack``
     - 759.675 by 759.675
     - 1,965.6, 151.2
   * - ``u_rd``
     - 686.1 by 686.1
     - 151.2, 1,058.4
   * - ``u_src_buf``
     - 598.505 by 598.505
     - 982.8, 1,058.4

The die of this run was 2,808.5 by 1,828.5 um, and the core has since been
made 150 um wider (see the settings table), for a die of 2,958.5 by
1,828.5 um. The power grid reached every block
through 168 VDD and 188 VSS stripe extensions, and every supply shape was
connected. After global and detailed placement the design held 21,831
standard cells, tap cells and repair buffers included, which fill 14.2% of
the core area left beside the blocks' 2,560,260 um^2. The worst slack before
clock-tree synthesis, with ideal clocks and estimated wires, was +1.820 ns
for setup and +0.077 ns for hold.

The abstracts of this dry run came from copies of the passing layouts of
the children, through the flow's ``generate_abstract`` step. A first full
run on the narrower core stopped in global route (see the settings table).

The second full run, ``make pnr PNR_TOP=bth_dma`` on commit f5dfafc with the
wider core, took its children from their layouts of the same commit and
their abstracts from ``make pnr-abstract``, and passed (see Layouts of this
release). Global route needed 15 extra iterations to remove its overflow.
The repair at global route left +0.019 ns of setup slack at ``o_wdata[58]``,
which the extracted parasitics after detailed route raised to +0.391 ns at
the slow corner. In detailed route the antenna check found 44, 5, 2 and 1
nets in turn, and each time the antenna repair added diodes and routing ran
again, until the check found none. The run took 132 minutes on four
threads, on a machine shared with a second layout. At the reduced size
``bth_dma`` cannot take ``bth_dma_rd``, whose header width
(``HDR_ENTRY_W``) is 98 bits there and 131 bits in its full layout, and
``bth_dma_rd`` has no reduced layout.

``bth_sel`` at the reduced size
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``bth_sel`` is laid out at the reduced size, with its scoring, choice and
correction units (``bth_sel_score``, ``bth_sel_choose`` and ``bth_sel_fix``)
as blocks from their own reduced layouts. All three are in
``REDUCED_UNITS``, because their widths follow the lane count. No instance in
``bth_sel`` sets a parameter of these children, so each reduced instance
matches the reduced layout of its module. ``scripts/pnr_blocks.py`` makes
``u_score``, ``u_choose`` and ``u_fix`` blocks when it is given the three
children at the reduced size. Given the full-size layout of the scoring or
the choice unit, it refuses them, because ``SLICE_CNT_W`` is 3 in the reduced
``u_score`` and 4 in the full layout, and ``CAND_GROUPS`` is 2 in the reduced
``u_choose`` and 4 in the full layout.

``bth_sel_summary`` stays flat, because it has no reduced layout. At the
reduced size its RAM of 32 words of 68 bits and the candidate table of 32
words of 64 bits are small enough for the RAM wrappers to build them of
flops (see Reduced size), and only the two root queues remain on SRAM
macros. The glue holds the row reader, the summary, the candidate table, the
queue RAMs, the write-out and the output FIFO.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Parameters in ``bth_sel``
     - In the layout
   * - ``u_rows``
     - ``bth_ws_reader``
     - ``ROW_DEPTH`` 4, ``KEEP_REL`` 1, ``BUFFERED`` 1
     - Flat
   * - ``u_score``
     - ``bth_sel_score``
     - none, as its reduced layout
     - Block
   * - ``u_table``
     - ``bth_ram_tp``
     - ``DEPTH`` 32, ``WIDTH`` 64
     - Flat, flops
   * - ``g_queue[0].u_queue``, ``g_queue[1].u_queue``
     - ``bth_ram_sp``
     - ``DEPTH`` 544, ``WIDTH`` 32
     - Flat, one ``RM_IHPSG13_1P_1024x32_c2_bm_bist`` each
   * - ``u_summary``
     - ``bth_sel_summary``
     - none
     - Flat, flops
   * - ``u_choose``
     - ``bth_sel_choose``
     - none, as its reduced layout
     - Block
   * - ``u_fix``
     - ``bth_sel_fix``
     - none, as its reduced layout
     - Block
   * - ``u_out_fifo``
     - ``bth_fifo``
     - ``WIDTH`` 73, ``DEPTH`` 2
     - Flat

On commit aa69d9f, ``make synth TOP=bth_sel SIZE=reduced`` gives 50,256
cells, 8,158 of them flops, with 820,573 um^2 of standard-cell area beside
the two queue RAMs of 416.64 by 336.46 um. ``make synth SIZE=reduced`` of
the three children on the same commit repeats their rows in the table under
Reduced size. Together they hold 26,672 cells, 2,840 flops and 383,726 um^2,
which leaves 23,584 cells, 5,318 flops and 436,847 um^2 for the glue. These
are differences of flat syntheses. The flow's synthesis of ``bth_sel`` with
its blocks has not been run.

The correction and scoring units sit side by side above a band of 375 um
along the bottom edge, and the choice unit above the scoring unit. The two
lower blocks have most of their pins on their bottom edges (845 of the 1,243
pins of ``u_fix`` and 750 of the 1,873 of ``u_score``), because each child
places its pins by connectivity in its own layout, so the band gives the
glue and its nets room below them. The two queue RAMs stand side by side
above the correction unit, which reads them, with their pins facing down
towards it. The 60 um halo keeps cells off the blocks and RAMs. The die is
2,198.5 by 2,100.5 um.

.. list-table::
   :header-rows: 1

   * - Block or RAM
     - Size (um)
     - Lower left corner (um)
   * - ``u_fix``
     - 912.925 by 912.925
     - 151.2, 453.6
   * - ``u_score``
     - 633.51 by 633.51
     - 1,360.8, 453.6
   * - ``u_choose``
     - 431.255 by 431.255
     - 1,360.8, 1,360.8
   * - ``g_queue[0]`` RAM
     - 416.64 by 336.46
     - 151.2, 1,512
   * - ``g_queue[1]`` RAM
     - 416.64 by 336.46
     - 756, 1,512

You lay out the three children first, write their abstracts, and then lay
out ``bth_sel``, in this order:

.. code-block:: sh

   make pnr PNR_TOP=bth_sel_score SIZE=reduced
   make pnr-abstract PNR_TOP=bth_sel_score SIZE=reduced
   make pnr PNR_TOP=bth_sel_choose SIZE=reduced
   make pnr-abstract PNR_TOP=bth_sel_choose SIZE=reduced
   make pnr PNR_TOP=bth_sel_fix SIZE=reduced
   make pnr-abstract PNR_TOP=bth_sel_fix SIZE=reduced
   make pnr PNR_TOP=bth_sel SIZE=reduced

The first run on commit bc6f95d had the blocks 133 um above the core edge,
and global route overflowed in that channel (see Earlier runs). The second,
on commit 4fe5524 with the floorplan above, passed with 42,933 cells and
+0.959 ns of setup slack at the slow corner. The same floorplan passed again
on commit 96b1bad, whose row is in Layouts of this release.
The correction unit pads its cells by one site in placement, which does not
change its core.

``bth_gmd_body`` and ``bth_gmd`` at the reduced size
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``bth_gmd`` is laid out at the reduced size, because its tail alone has
59,080 cells at full size (``make synth TOP=bth_gmd_tail``). Its children
must then come from reduced layouts.
No instance in ``bth_gmd`` or ``bth_gmd_body`` sets a parameter, and every
size comes from ``BTH_REDUCED`` in the packages, so each reduced instance
matches the reduced layout of its module. ``bth_gmd_body`` is laid out flat,
and its layout then becomes a block of ``bth_gmd`` beside the tail. The cell
counts below are those of ``make synth TOP=<module> SIZE=reduced``.

.. list-table::
   :header-rows: 1

   * - Layout
     - Instance
     - Module
     - Cells
     - In the layout
   * - ``bth_gmd_body``
     - ``u_step_one``, ``u_step_two``
     - ``bth_gmd_body_step``
     - 15,903 each
     - Flat
   * - ``bth_gmd_body``
     - ``u_bank``
     - ``bth_gmd_bank``
     - 4,302 and 6 RAMs
     - Flat
   * - ``bth_gmd``
     - ``u_tail``
     - ``bth_gmd_tail``
     - 29,189
     - Block
   * - ``bth_gmd``
     - ``u_body``
     - ``bth_gmd_body``
     - 49,661
     - Block
   * - ``bth_gmd``
     - ``u_script``
     - ``bth_gmd_script``
     - 4,678
     - Flat

In ``bth_gmd_body`` signals are routed up to Metal5 only, so that the body
can become a block whose abstract keeps TopMetal1 and TopMetal2 for its
supply pins. ``bth_gmd_script`` stays flat in ``bth_gmd``, because its full
layout does not match the reduced instance, whose ports are narrower, and its
cells fit in the glue of ``bth_gmd``. ``bth_gmd_ctrl`` is part of the tail's
layout.

The six bank RAMs of 784 by 191 um stand in the upper half of the body in two
columns of three, with their pins facing down and the rows 119 um apart, as
in the reduced layout of ``bth_gmd_bank``. The steps, the row registers and
the bank's cells get the lower half, about 2.2 mm^2. The 60 um halo keeps
cells off every RAM and block.

.. list-table::
   :header-rows: 1

   * - Layout
     - Die (um)
     - Block or RAM
     - Lower left corner (um)
   * - ``bth_gmd_body``
     - 2,070.5 by 2,080.5
     - ``u_bank`` RAMs, columns 0 to 2 and 3 to 5
     - x = 151.2 and 1,134, y = 1,171.8, 1,481.76 and 1,791.72
   * - ``bth_gmd``
     - 4,100.5 by 2,450.5
     - ``u_body``
     - 151.2, 151.2
   * - ``bth_gmd``
     - 4,100.5 by 2,450.5
     - ``u_tail``
     - 2,721.6, 151.2

The core of ``bth_gmd`` was sized for the earlier body of 2,353.5 by
2,183.5 um, so it holds the body layout of 2,070.5 by 2,080.5 um, and a tail
layout up to 1,300 um square.

You lay out the children first, write their abstracts, and then lay out
``bth_gmd``, in this order:

.. code-block:: sh

   make pnr PNR_TOP=bth_gmd_tail SIZE=reduced
   make pnr-abstract PNR_TOP=bth_gmd_tail SIZE=reduced
   make pnr PNR_TOP=bth_gmd_body SIZE=reduced
   make pnr-abstract PNR_TOP=bth_gmd_body SIZE=reduced
   make pnr PNR_TOP=bth_gmd SIZE=reduced

The flat body passes on commit 8051788 (see Layouts of this release), and
``make pnr-abstract`` wrote its views. The three earlier runs took the two
steps as blocks from the layout of ``bth_gmd_body_step``, which still passes
on its own (see Earlier runs). The first stopped in macro placement
(MPL-0040), and the second and third overflowed in global route over the
step blocks, whose abstracts leave no routing capacity below TopMetal1,
because the nets between the steps and the row registers had only the
channels beside the blocks. Flat, the same nets route over the step logic,
and global route finished with no overflow.

``make pnr PNR_TOP=bth_gmd SIZE=reduced`` was run on commit 3096e35 with the
tail and body layouts of commit 0419c63 and their abstracts, and it failed in
clock tree synthesis. Two faults stand in its way, and neither is mended yet.

- Setup. After detailed placement, with ideal clocks, the worst setup slack
  was -3.834 ns, from ``i_tail_ready`` through the tail to its ``o_done``
  and on through the glue to ``i_start`` of the body. The path takes the
  4.0 ns input budget, 4.110 ns inside the tail, 1.9 ns of glue and
  buffering, and 7.458 ns of setup time in the body's model plus its 1.198 ns
  clock tree. Each child meets the port budgets on its own, but a path that
  passes through one child combinationally into another is longer than one
  cycle. ``make synth`` of the whole block, which times the path from its
  true start in ``bth_sel``, has +3.913 ns of worst setup slack. A mend would
  be in the RTL, a register between the tail's end and the body's start,
  which changes the cycle at which a pass's body starts.
- Hold. The glue's 2,353 flops are spread over the die of 4,100.5 by
  2,450.5 um, and their clock net has an average sink wire length of
  3,371 um. After the clock tree was built, 2,383 endpoints had hold
  violations, the worst -3.758 ns at the header register (``o_hdr``). The
  start points of these paths were not traced. Hold repair
  inserted 7,913 buffers, reached the buffer limit at -0.693 ns and stopped
  the run (RSZ-0060). A smaller die for the glue, or blocks that stand
  closer to their ports, would shorten the tree. No run has tried either.

So ``bth_gmd`` has no passing layout. Its two children pass on their own,
the pass control is part of the tail's layout, and the script has a passing
layout at full size only (see Modules and their layouts).

Earlier runs
~~~~~~~~~~~~

The runs below came before the layouts of this release or have not passed, and
they are not counted in the list of modules above. Most were made before some
of the settings above, and some on earlier RTL. In the RTL column, unchanged
since means that the unit's RTL has not changed since the run.
``make pnr-report`` does not print these runs, because it reads only the
layouts of ``PNR_LAYOUTS``. Their work folders were lost.

.. list-table::
   :header-rows: 1
   * - Unit
     - Size
     - RTL
     - Result
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Run time
     - Command
   * - ``bth_sort``
     - full
     - unchanged since
     - pass
     - +5.591 / +6.622
     - +0.391 / +0.178
     - 183 min
     - ``make pnr PNR_TOP=bth_sort``
   * - ``bth_syn``
     - full
     - unchanged since
     - pass
     - +4.644 / +6.255
     - +0.532 / +0.164
     - 115 min
     - ``make pnr PNR_TOP=bth_syn``
   * - ``bth_enc``
     - full
     - unchanged since
     - pass
     - +4.440 / +7.072
     - +0.290 / +0.178
     - 53 min
     - ``make pnr PNR_TOP=bth_enc``
   * - ``bth_dma_wr``
     - reduced
     - unchanged since
     - pass
     - +4.383 / +6.113
     - +0.354 / +0.178
     - 88 min
     - ``make pnr PNR_TOP=bth_dma_wr SIZE=reduced``
   * - ``bth_cmdq``
     - full
     - before the held claim of one queue
     - pass
     - +1.104 / +5.528
     - +0.607 / +0.187
     - 184 min
     - ``make pnr PNR_TOP=bth_cmdq``
   * - ``bth_regs``
     - full
     - unchanged since
     - pass
     - +1.201 / +6.395
     - +0.539 / +0.192
     - 147 min
     - ``make pnr PNR_TOP=bth_regs``
   * - ``bth_ctx``
     - full
     - unchanged since
     - hold missed at 25 SRAM macro inputs
     - +1.805 / +5.639
     - -0.390 / -0.156
     - 179 min
     - ``make pnr PNR_TOP=bth_ctx``
   * - ``bth_ctx_resume``
     - full
     - before the registered abort and the pick tree
     - two runs stopped by hand in global route while it removed overflow
     - +0.793 (clock tree, both corners)
     - +0.200 (clock tree, both corners)
     - 34 min to the clock tree
     - ``make pnr PNR_TOP=bth_ctx_resume``
   * - ``bth_sort_queue``
     - reduced
     - before the payload RAM
     - stopped by hand after the clock tree
     - +2.826 (clock tree, both corners)
     - +0.200 (clock tree, both corners)
     - 29 min to the clock tree
     - ``make pnr PNR_TOP=bth_sort_queue SIZE=reduced``
   * - ``bth_newt``
     - reduced
     - unchanged since
     - two runs stopped by hand in the first detailed-route iteration
     - +3.912 (global route, both corners)
     - +0.193 (global route, both corners)
     - 44 min to global route
     - ``make pnr PNR_TOP=bth_newt SIZE=reduced``
   * - ``bth_dma_pack``
     - full
     - unchanged since
     - stopped by hand in the 21st detailed-route iteration, at 36 to 39
       violations since the fourth, with the 17.5 um core margin
     - +2.716 (global route, both corners)
     - +0.199 (global route, both corners)
     - 4 min to global route
     - ``make pnr PNR_TOP=bth_dma_pack``
   * - ``bth_sel_fix``
     - full
     - unchanged since
     - stopped by hand in detailed route at 21,875 violations, without cell
       padding and with the 17.5 um core margin
     - +3.855 (global route, both corners)
     - +0.202 (global route, both corners)
     - 14 min to global route
     - ``make pnr PNR_TOP=bth_sel_fix``
   * - ``bth_ctx_resume``
     - full
     - unchanged since
     - global route failed with an overflow of 6,521 (GRT-0116), at 20%
       utilization with its pins two tracks apart
     - +2.819 (clock tree, both corners)
     - +0.200 (clock tree, both corners)
     - 10 min to the clock tree
     - ``make pnr PNR_TOP=bth_ctx_resume``
   * - ``bth_sort_queue``
     - full
     - unchanged since
     - global route failed with GRT-0183, at 20% utilization with signals
       routed up to Metal5
     - +0.104 (clock tree, both corners)
     - +0.201 (clock tree, both corners)
     - 4 min to the clock tree
     - ``make pnr PNR_TOP=bth_sort_queue``
   * - ``bth_cmdq``
     - full
     - unchanged since
     - stopped in the 19th detailed-route iteration, at 87 Metal3 spacing
       violations and shorts since the fifth, every one between an input or
       output pin and the VDD via pads of the ring at its right edge, with the
       17.5 um core margin
     - not recorded
     - not recorded
     - not recorded
     - ``make pnr PNR_TOP=bth_cmdq``
   * - ``bth_hdd``
     - reduced
     - unchanged since
     - routed with no violation and missed setup on the path from ``i_rst_n``
       through the reset gating of the record select to ``o_payload[14]``, with
       no setup margin and the 17.5 um core margin
     - -0.073 (slow)
     - not recorded
     - not recorded
     - ``make pnr PNR_TOP=bth_hdd SIZE=reduced``
   * - ``bth_sel_summary``
     - full
     - unchanged since
     - floorplanning stopped, because its macros were wider than the core at
       35% utilization
     - not recorded
     - not recorded
     - not recorded
     - ``make pnr PNR_TOP=bth_sel_summary``
   * - ``bth_sel_summary``
     - full
     - unchanged since
     - global route overflowed in 80 places over the macros, at 12% utilization
       with signals routed up to Metal5
     - not recorded
     - not recorded
     - not recorded
     - ``make pnr PNR_TOP=bth_sel_summary``
   * - ``bth_sort_queue``
     - full
     - unchanged since
     - detailed route ended after 64 iterations with three Metal5 shorts
       between one signal net and the VDD and VSS stripes, with every TopMetal1
       track counted and no setup margin. The worst setup path, from
       ``i_sort_ready`` into a payload macro, carried seven hold delay cells
       (about 4.8 ns) added for the guard band at the macro inputs
     - -0.367 / +6.071
     - +0.527 / +0.152
     - 59 min
     - ``make pnr PNR_TOP=bth_sort_queue``
   * - ``bth_ctx_resume``
     - full
     - unchanged since
     - pass with the settings above, but its work folder was lost before the
       run entered the table of this release
     - as its row in Layouts of this release
     - as its row in Layouts of this release
     - not recorded
     - ``make pnr PNR_TOP=bth_ctx_resume``
   * - ``bth_ctx_resume``
     - full
     - unchanged since
     - stopped by hand after three detailed-route iterations, on commit f5dfafc
     - +2.542 (global route)
     - +0.196 (global route)
     - not recorded
     - ``make pnr PNR_TOP=bth_ctx_resume``
   * - ``bth_sel_score``
     - full
     - unchanged since
     - reached no violation in detailed route, but its work folder was lost
       before the run entered the table of this release
     - not recorded
     - not recorded
     - not recorded
     - ``make pnr PNR_TOP=bth_sel_score``
   * - ``bth_gmd_bank``
     - full
     - unchanged since
     - stopped by hand in global route, on commit 0781ce8 with signals routed
       up to TopMetal1. Global route ran 29 extra iterations to remove
       overflow over the RAMs, dropped the non-default rule of one clock net
       and was in the eleventh iteration of a second round when it was stopped
     - +2.841 (clock tree, both corners)
     - +0.200 (clock tree, both corners)
     - 43 min in global route
     - ``make pnr PNR_TOP=bth_gmd_bank``
   * - ``bth_dma``
     - full
     - unchanged since
     - stopped in global route, which overflowed in 294 places in the channel
       right of the third packer, with the core edge 65 um from that packer
     - not recorded
     - not recorded
     - not recorded
     - ``make pnr PNR_TOP=bth_dma``
   * - ``bth_gmd_body``
     - reduced
     - unchanged since
     - synthesis and floorplan passed, and macro placement stopped with
       MPL-0040, because the macro placer found no place for the six RAMs
       around the fixed blocks
     - not recorded
     - not recorded
     - not recorded
     - ``make pnr PNR_TOP=bth_gmd_body SIZE=reduced``
   * - ``bth_gmd_body``
     - reduced
     - unchanged since
     - stopped by hand in the twelfth extra iteration of global route, on
       commit aa69d9f with the RAMs fixed and the die of 2,108.5 um square.
       The congestion report of the tenth iteration listed its limit of
       20,000 overflowing cells with a total overflow of 37,618 (38,607 in
       the fifth), 15,876 of it over the RAMs and 14,042 over the step
       blocks. The pins of the step layout of commit 0781ce8 were spread
       over all four edges, so the nets from step to step and back to the
       row registers had to go round the blocks
     - +0.041 (clock tree, both corners)
     - +0.200 (clock tree, both corners)
     - about 44 min, 20 of them in finished stages
     - ``make pnr PNR_TOP=bth_gmd_body SIZE=reduced``
   * - ``bth_gmd_body_step``
     - reduced
     - unchanged since
     - pass on commit 0781ce8 with its pins placed by connectivity on all
       four edges, 19,038 cells at 36.9% utilization, 0 of 19,902 nets
       unrouted, no DRC or antenna violation. It was replaced by the layout
       with the pins on two edges
     - +0.794 / +4.734
     - +1.065 / +0.849
     - 43 min
     - ``make pnr PNR_TOP=bth_gmd_body_step SIZE=reduced``
   * - ``bth_gmd_body``
     - reduced
     - unchanged since
     - stopped by hand in the sixteenth extra iteration of global route, on
       commit ae8c782 with the die of 2,353.5 by 2,183.5 um and the steps'
       pins on two edges. The congestion reports gave a total overflow of at
       least 49,113 in the fifth iteration (the report's limit of 20,000
       cells was reached), 45,784 in the tenth and 71,394 in the fifteenth,
       nearly all of it over the step blocks
     - +0.255 (clock tree, both corners)
     - +0.200 (clock tree, both corners)
     - 36 min, 16 of them in finished stages
     - ``make pnr PNR_TOP=bth_gmd_body SIZE=reduced``
   * - ``bth_gmd_bank``
     - reduced
     - unchanged since
     - stopped in global route on commit bc6f95d, with an overflow of 179
       after 30 extra iterations in the channels at the pin ends of the RAMs.
       The macro placer had stacked five of the six RAMs 60 um apart with
       their pins at mixed ends
     - +1.586 (clock tree, both corners)
     - +0.200 (clock tree, both corners)
     - 10 min
     - ``make pnr PNR_TOP=bth_gmd_bank SIZE=reduced``
   * - ``bth_sel``
     - reduced
     - unchanged since
     - stopped in global route on commit bc6f95d, with an overflow of 5,967
       after 30 extra iterations, most of it in the 133 um channel below the
       correction and scoring blocks, which face it with 845 and 750 of their
       pins
     - +0.915 (clock tree, both corners)
     - +0.200 (clock tree, both corners)
     - 27 min
     - ``make pnr PNR_TOP=bth_sel SIZE=reduced``
   * - ``bth_newt``
     - reduced
     - unchanged since, flow settings changed
     - pass
     - +3.452 / +5.762
     - +0.389 / +0.163
     - 97 min
     - ``make pnr PNR_TOP=bth_newt SIZE=reduced``
   * - ``bth_ctx``
     - full
     - before the soft engine work
     - pass
     - +2.244 / +5.772
     - +0.531 / +0.159
     - 80 min
     - ``make pnr PNR_TOP=bth_ctx``
   * - ``bth_gmd``
     - reduced
     - unchanged since
     - failed in clock tree synthesis (RSZ-0060), -3.834 ns setup slack after placement
     - not reached
     - not reached
     - 10 min
     - ``make pnr PNR_TOP=bth_gmd SIZE=reduced``
   * - ``bth_regs``
     - full
     - before the soft engine work
     - pass
     - +1.641 / +6.392
     - +0.509 / +0.196
     - 59 min
     - ``make pnr PNR_TOP=bth_regs``
   * - ``bth_sort_queue``
     - full
     - unchanged since
     - miss: setup, -0.001 ns on commit 3e97e74 with a setup margin of 0.5 ns
     - -0.001 / +5.966
     - +0.612 / +0.186
     - 28 min
     - ``make pnr PNR_TOP=bth_sort_queue``
   * - ``bth_hdd``
     - reduced
     - before the soft engine work
     - pass
     - +0.491 / +4.620
     - +0.538 / +0.162
     - 111 min
     - ``make pnr PNR_TOP=bth_hdd SIZE=reduced``
   * - ``bth_sort_queue``
     - full
     - before the soft engine work
     - pass
     - +0.408 / +6.466
     - +0.527 / +0.150
     - 48 min
     - ``make pnr PNR_TOP=bth_sort_queue``

The first ten runs used two threads each on a machine shared by up to six
layout runs, a ``.ci/run`` and gate-level builds. Most of their time was in
detailed route, which needed five or six iterations and ran again after the
antenna repair added diodes. The ``bth_cmdq`` run of that group went from
16,640 violations to 8,193, 7,393, 743, 14 and 0.

``bth_dma_rd``, ``bth_dma_bytebuf``, ``bth_dma_pack``, ``bth_enc``, ``bth_syn``
and ``bth_sort`` were also laid out once before their runs in Layouts of this
release, on the same RTL and settings, in work folders that were lost. Each
gave the same cell count, utilization, slacks and net counts both times, and
only the run times differ, because the machine was shared.


Gate-level runs
---------------

``make gl`` runs the netlist of ``make synth``
(``build/synth/bth_top/netlist.v``), so run ``make synth`` first. It fails when
the netlist is missing or older than the RTL, or when the IHP SG13G2 cell
models are not under ``PDK_ROOT``. It runs three parts, which you can also run
alone.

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

Every run is zero-delay, with no SDF annotated, so the gate-level runs check
function and reset, not timing. The test plan, section Gate-level runs, gives
the benches and their checks.

The table gives the results of the three parts of ``make gl PYTHON=<python>``
on the netlists that ``make synth`` wrote from the RTL or commit of each row.
Without reset the bench of ``make gl-reset`` must see unknown or wrong control
outputs, and it counts each one as an error.

.. list-table::
   :header-rows: 1

   * - Netlist
     - ``make gl-sram``
     - ``make gl-reset``
     - ``make gl-smoke``
     - Flatten
     - Verilator build
   * - Commit 8ef6d47, the netlist of ``make synth`` on commit b6c719f,
       whose RTL is the same, 473,871 cells
     - pass
     - pass, every control output at its reset value from the first reset edge
       on, and 459 errors without reset
     - pass, ``top_smoke`` ends at cycle 952, and the three reset and
       Q-Channel tests pass
     - 132 s
     - 655 s, 10.1 GB and 886 s for the whole ``make gl``, on a machine
       shared with two test runs
   * - Commit b33de57, release RTL, the netlist of ``make synth`` on commit
       bc6f95d, 474,709 cells
     - pass
     - pass, every control output at its reset value from the first reset edge
       on, and 459 errors without reset
     - pass, ``top_smoke`` ends at cycle 952, and the three reset and
       Q-Channel tests pass
     - 108 s
     - 722 s on a machine shared with a ``.ci/run``
   * - Release RTL, an earlier ``make synth`` whose commit was not recorded,
       474,709 cells
     - pass
     - pass, every control output at its reset value from the first reset edge
       on, and 459 errors without reset
     - pass, ``top_smoke`` ends at cycle 952
     - 138 s
     - 777 s on a machine with nothing else running
   * - Commit 0781ce8, release RTL, 474,709 cells
     - pass
     - pass, every control output at its reset value, and 459 errors without
       reset
     - not run
     - finished
     - stopped by hand before it finished
   * - Commits 3fea2d0, be25f07 and 14950e0, with 538,030, 538,013 and 540,803
       cells
     - pass
     - pass
     - pass
     - 629 s for be25f07 and 272 s for 14950e0
     - 1,316 to 2,418 s, and 11.5 GB for be25f07

The test plan, section Gate-level runs, gives the figures of an older netlist,
on which every top-level test was run once.

``make gl-layout PNR_TOP=<unit>`` runs a unit's own testbench, also
zero-delay, on the final netlist of its layout (``6_final.v``). The test
plan, section Unit tests on layout netlists, lists the layout netlists run
so far, the RTL they were taken on, and their results and times.

The first ``make gl`` takes 15 to 60 minutes, most of it in the Verilator build
and the flattening (see the table). The top-level tests need the Python of
``.ci/run`` (``build/venv``) or one passed as ``PYTHON``. Once they are built,
``make gl`` takes about 4 minutes.


Soft engines
------------

The rows above are those of the release RTL. The work on a second soft engine
after it (commit e09bd8a) rewrote the soft queue, gave ``bth_hdd`` one hard
request and verdict port per engine, served the hard readers of the word store
first, added the ``CONFIG`` register and wrapped the engine in ``bth_soft``.
``make synth ENGINES=2`` builds the design with two engines
(``BTH_SOFT_ENGINES=2``) and writes to ``build/synth/<unit>-e2``. Each row was
run on a machine that other builds shared.

.. list-table::
   :header-rows: 1

   * - Unit and build
     - Cells
     - Flops
     - SRAM macros
     - Area (um^2)
     - Worst setup slack, slow (ns)
     - Commit
     - Command
   * - ``bth_top``, one engine
     - 473,472
     - 53,231
     - 48
     - 10,632,710
     - +4.020
     - b04501d
     - ``make synth``
   * - ``bth_top``, two engines
     - 775,014
     - 79,113
     - 81
     - 17,308,036
     - +3.869
     - 224c3a9
     - ``make synth ENGINES=2``
   * - ``bth_sort_queue``, one engine
     - 3,961
     - 733
     - 12
     - 700,434
     - +4.156
     - 224c3a9
     - ``make synth TOP=bth_sort_queue``
   * - ``bth_sort_queue``, two engines
     - 4,880
     - 1,118
     - 12
     - 727,680
     - -0.297
     - 224c3a9
     - ``make synth TOP=bth_sort_queue ENGINES=2``
   * - ``bth_hdd``, one engine
     - 62,425
     - 5,470
     - 0
     - 888,882
     - +1.604
     - b04501d
     - ``make synth TOP=bth_hdd``

Commits b04501d and 224c3a9 have the same RTL. An earlier run on commit
a8e9594, whose soft queue chose an unpinned word's engine in a second
selection after the entry, gave the two-engine top 774,802 cells at
+4.134 ns and its soft queue +1.368 ns at unit level. The two-engine
soft queue misses by 0.297 ns at unit level, on the path from the pass count
input ``i_passes`` (with the 4 ns input budget of ``syn/constraints.sdc``)
through the engine choice to the read address of the payload RAM. In
``bth_top`` that input comes from a flop of ``bth_soft_pass`` in ``bth_soft``. The worst path of the release, at the read enable of the soft
queue's payload RAM, is gone, because the queue now reads a payload in the
cycle after its choice. At two engines every context bank exists once per
engine, which gives the 33 extra macros (design review, finding 25). No
layout and no gate-level run have been made of either build since the release.

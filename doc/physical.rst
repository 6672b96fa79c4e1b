Synthesis and layout
====================

The block is taken to a netlist and a layout with the stock OpenROAD flow for IHP SG13G2. You need
the flow in ``$FLOW_HOME`` and the PDK in ``$PDK_ROOT``. One flow configuration and one SDC file in
``syn/`` serve both builds and every size, and the flow writes everything under ``build/syn/``.
Neither target runs in CI.

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``make synth``
     - Synthesizes ``chp_l5_top`` at full size (12 slices, 48 channels), then reports cells, area
       and flops per unit beside the budgets and the worst setup paths at the slow corner
   * - ``make synth_unit UNIT=chp_idu``
     - Synthesizes one unit module alone, with the parameters it has in the full-size build, and
       prints its cells, flops and macros beside its budget
   * - ``make pnr``
     - Takes ``chp_l5_top`` with one slice (4 channels) through floorplan, placement, clock tree,
       routing and fill, then checks slack, router DRC and unrouted nets with
       ``syn/layout_report.py``

The targets run the flow with ``NUM_CORES=4`` under ``nice``. To run another build or size, call
the flow yourself with ``DESIGN_NAME`` and ``NUM_SLICES``, for example:

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/syn \
        DESIGN_NAME=chp_l5_dual_top NUM_SLICES=1

Flow setup
----------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/config.mk``
     - Flow variables, the SRAM macro list for each size, corners and margins
   * - ``syn/constraint.sdc``
     - Clock, port delays, drive and load, and the one false path
   * - ``syn/pdn.tcl``
     - The platform's standard-cell grid plus a grid over the SRAM macros
   * - ``syn/layout_checks.tcl``
     - Hook after the flow's final report that writes the worst setup and hold slack of each
       corner, with the final parasitics, and the count of unrouted nets
   * - ``syn/canonicalize.tcl``
     - Hook after the flow reads the RTL that lets identical instances share one module and, for
       ``make synth_unit``, keeps only the named unit
   * - ``syn/merge_modules.py``
     - Finds the modules whose bodies are copies of another, for ``syn/canonicalize.tcl``
   * - ``syn/budgets.txt``
     - Cell budget of each unit at full size, from the architecture
   * - ``syn/synth_report.tcl``
     - Per-unit area beside the budgets and post-synthesis timing, run by ``make synth`` and
       ``make synth_unit``
   * - ``syn/layout_report.py``
     - Reads ``6_layout_checks.rpt`` and the router's DRC count from the flow's metrics, and fails
       on a missed check, a missing report or an unparsed line

The configuration reads the build's file list (``rtl/chp_l5_top.f`` or ``rtl/chp_l5_dual_top.f``)
and passes ``NumSlices`` to the top as a parameter. The design is read by the slang frontend
(``SYNTH_HDL_FRONTEND = slang``) and synthesized with ``SYNTH_ARGS = -noabc``, because without it
adders map to slow ripple chains. ``SYNTH_HIERARCHICAL = 1`` keeps the unit boundaries, so that
area can be reported per unit.

The SRAM macros are passed to the flow through ``ADDITIONAL_LEFS``, ``ADDITIONAL_GDS`` and the
``ADDITIONAL_*_LIBS`` variables. Every macro of the PDK is listed, because the RAM wrappers pick
macros by area for each array size (see :doc:`memories`) and a list by hand went stale whenever a
unit changed an array. A macro that no wrapper picks costs only the time to read its views. If no
macro is found under ``$PDK_ROOT``, the flow stops at once.

The macros bring their supplies out as ``VDD!``, ``VDDARRAY!`` and ``VSS!`` stripes on Metal4.
``syn/pdn.tcl`` joins ``VDD!`` and ``VDDARRAY!`` to ``VDD`` and ``VSS!`` to ``VSS``, crosses the
pins with Metal5 stripes on a 20 µm pitch, and connects those to the TopMetal1 stripes of the
core grid. Fill uses ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only, because the decap cells break
rule M1.b of the PDK's DRC deck.

Shared modules
--------------

The slang frontend elaborates every instance as a module of its own, named after the module and
the instance path (for example ``chp_corr_code$chp_l5_top.core.corr.gen_slice[3].slice_unit.code``),
and ABC maps each module on its own. Without sharing, the twelve slices and their code generators
were mapped twelve times. ``syn/canonicalize.tcl`` therefore writes the elaborated design out once,
and ``syn/merge_modules.py`` compares the module bodies with the frontend's numbered names
(``$procmux$1234`` and the like) set aside and every child instance pointed at the module kept for
its body. Every copy is then replaced by the first module of its group, and the copies are dropped.
The log line ``canonicalize: N modules are copies of another`` gives the count.

Only bodies that are equal after elaboration are merged, so an instance that differs in one
parameter keeps a module of its own. For this reason the correlator passes the slice position to
each slice as the port ``slice_index`` rather than as a parameter, and all twelve slices share one
module. Note that a unit that gives each copy of a large submodule its own parameter value loses
this sharing, so pass such values as ports where the logic allows it.

Before the merge, the hook also splits every indexed select of the elaborated design into a tree of
multiplexers. Otherwise Yosys turns a constant table indexed by a signal, such as the FFT twiddle
tables of up to 16,384 bits, into a ROM, and the flow's memory check refuses any memory over 4,096
bits. The PDK has no ROM macro, and the ROM would be mapped to the same logic later in any case.
The check still applies to every array that is written, so storage must go through the RAM
wrappers as before.

One unit
--------

``make synth_unit UNIT=<module>`` runs the same flow, frontend and options as ``make synth`` on
the full-size build and keeps only the named module after elaboration. The module therefore has
the parameters of the 12-slice build, and its interface ports appear as flat ports. The SRAM
macros are black boxes, as in the full run. The unit is synthesized as the top of its own run in
``build/syn/*/ihp-sg13g2/chp_l5_top_s12/unit_<module>/``. The full run keeps every module
boundary as well, so a unit's figures come close to its share of the full run.

``UNIT`` names a module, not an instance, for example ``chp_idu``, ``chp_dma`` or
``chp_corr_slice``. The target fails if the module does not exist in the build or if it has more
than one distinct body there. It ends with one line:

.. code-block:: none

   synth unit: chp_timebase 6683 standard cells, 1445 flops, 0 macros, within its budget of 10000

Standard cells exclude the macros, as the budgets do. The budgets are those of the architecture,
read from ``syn/budgets.txt``. A module without a budget (a submodule such as
``chp_corr_collector``) is reported with ``no budget in the plan``. The target reports no timing,
because port delays of a unit alone mean little. A unit of a few thousand cells takes about a
minute, and the elaboration of the whole build takes part of that.

The target stops with an error when ``yosys`` or ``openroad`` is missing, when ``FLOW_HOME`` holds
no flow, when a step of the flow fails, when ``syn/budgets.txt`` has a line it cannot read, or when
the report has no result line.

Timing constraints
------------------

Timing is checked at two corners, ``slow`` (1.08 V, 125 °C) and ``fast`` (1.32 V, −40 °C for the
standard cells, −55 °C for the macros), set by ``CORNERS = slow fast``. Hold repair aims at
0.2 ns of slack (``HOLD_SLACK_MARGIN``), so that the fast corner keeps a margin after routing.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk``
     - 12.219 ns (81.84 MHz)
     - Eight times the L5 chip rate
   * - Setup uncertainty
     - 0.2 ns
     - Jitter of the clock source
   * - Input delay, maximum
     - 4.9 ns
     - The driving flop of a neighbour on the same clock, its clock-to-output and its route take
       40 % of the period, which leaves 60 % for the first stage inside the block
   * - Input delay, minimum
     - 0.5 ns
     - The earliest change at an input after the clock edge, for hold at the input flops
   * - Output delay, maximum
     - 4.9 ns
     - Route and setup time of the receiving flop take 40 % of the period
   * - Output delay, minimum
     - −0.2 ns
     - Hold time of the receiving flop
   * - Input drive
     - ``sg13g2_buf_4``
     - A buffered neighbour
   * - Output load
     - 20 fF
     - A short route to one neighbour

The delays are applied to every port but ``clk``, the AXI ports, the antenna sample and gain
ports, ``pps`` and ``irq`` alike. They are budgets for a neighbour on the same clock, so adjust
them to the real neighbours when the block is placed on a chip.

``rst_n`` and ``time_mark`` have no phase relation to ``clk``. Each drives only the first flop of
a two-flop synchronizer (``chp_reset_sync`` in the core and ``chp_sync`` in the time base), so
the paths from these two ports are declared false. The port delays stay on them, and there is no
other timing exception. A unit synthesized alone has neither port, so ``make synth_unit`` leaves
the false path out. The flow therefore reports one unconstrained endpoint, the D pin of the
first flop in ``core/reset_sync``. The time-mark flop is still timed from the synchronous reset
that gates its input.

Sizes
-----

The full-size block is far over 40,000 cells, so ``make pnr`` lays it out with one slice instead
of twelve. The slices are copies of one module, so a path inside a slice meets the same logic at
both sizes. What one slice cannot show is the fan-out of the shared buses to twelve slices and the
row multiplexers of the deeper RAM tiles, which only the full-size timing of ``make synth`` can
show. Note that one slice still synthesizes to about 319,000 cells (see Results), so even the
reduced layout is a long run.

Results
-------

``make synth`` completes at full size (``chp_l5_top``, 12 slices). It was run twice for this
release, on the tree at its start and again after the collector's fix below. Yosys took 52 min 22 s
in the first run and 1 h 18 min 58 s in the second, with 2,388 and 2,268 CPU seconds. The second run
shared the machine with a test run at seven jobs and got 47 % of its four cores, so its wall time
says more about the load than about the design, and the hour that the architecture allows was met
only by the first run. The report step (``repair_design`` and the timing checks) takes another 11 to
15 minutes.

The table gives the figures of the second run that ``syn/synth_report.tcl`` reads from the netlist,
beside the budgets of the architecture. Standard cells exclude the macros. Every instance is
counted, so the twelve slices count twelve times although they are mapped once. Area is the sum of
the cell outlines, macros included.

.. list-table:: Full-size synthesis of ``chp_l5_top`` (``make synth``)
   :header-rows: 1

   * - Unit
     - Standard cells
     - Budget
     - Macros
     - Flops
     - Area (µm²)
   * - ``corr``
     - 664,882
     - 260,000
     - 11
     - 113,168
     - 12,553,043
   * - ``acq``
     - 188,609
     - 60,000
     - 47
     - 22,627
     - 21,080,554
   * - ``idu``
     - 103,067
     - 40,000
     - 23
     - 13,105
     - 3,486,035
   * - ``loop``
     - 48,292
     - 50,000
     - 20
     - 6,374
     - 2,547,735
   * - ``regs``
     - 25,071
     - 15,000
     - 3
     - 3,038
     - 797,800
   * - ``dma``
     - 25,070
     - 15,000
     - 2
     - 5,540
     - 843,138
   * - ``fec``
     - 18,647
     - 25,000
     - 11
     - 2,929
     - 2,093,148
   * - ``seq``
     - 14,808
     - 15,000
     - 7
     - 2,194
     - 783,282
   * - ``fe``
     - 7,424
     - 10,000
     - 0
     - 752
     - 103,014
   * - ``timebase``
     - 6,613
     - 10,000
     - 0
     - 1,445
     - 128,191
   * - ``snapshot``
     - 5,088
     - 10,000
     - 7
     - 930
     - 3,533,649
   * - ``reset_sync`` and top level
     - 5
     -
     - 0
     - 2
     - 125
   * - Total
     - 1,107,576
     -
     - 131
     - 172,104
     - 47,949,714

Five units are over their budgets: the correlator two and a half times, the acquisition engine
three times, the IDU two and a half times, and the register file and the DMA by two thirds. The
sequencer, the loop engine, the FEC unit, the front end, the time base and the snapshot memory are
within theirs. In the first run the correlator gave 809,829 cells. The collector, the latch stream
and the event store now select their registers with one-hot selects and write each event entry
from one slice only, and the slice was split (``chp_corr_slice`` 36,307 cells in
``make synth_unit``), which together took 144,947 cells off the correlator. The correlator's storage
that stays in flops is argued in :doc:`correlator` (Storage).

The timing part of ``syn/synth_report.tcl`` runs ``repair_design`` first, which buffers and resizes
as placement would, still without wires (OpenSTA takes the wire-load model of the slow Liberty
file), and then lists the worst setup endpoints and paths at the slow corner.

.. list-table:: Setup at the slow corner after ``repair_design`` (``make synth``)
   :header-rows: 1

   * - Figure
     - First run
     - Second run
   * - Worst slack
     - −29.74 ns
     - +0.43 ns (met)
   * - Total negative slack
     - −40,829 ns
     - 0
   * - Failing endpoints
     - 7,197, all in the correlator's collector (6,657 register bits, the 512 bits of the output
       stage, 14 full and 14 overrun bits)
     - none
   * - Worst path
     - The round-robin pick, decoded in the take cycle into the select of 48 registers of 512 bits
       and into the register enables, through nets of 485 and 1,023 loads
     - The IDU's shared multiplier into its product register (``core/idu/shared_multiply``), met
       with 0.43 ns to spare

The second run inserted 4,724 buffers on 51,865 nets in ``repair_design`` and met setup at every
endpoint. The figure is without wires, so the margin of the tightest paths (the IDU's shared
multiplier, 0.43 ns) must be confirmed after placement, which ``make synth`` does not do.

In the first run the collector took a dump into its output stage in the cycle of the round-robin
pick, so the picker's result drove the select of every register bit. The collector now frees the
register in the take cycle and copies it into the output stage one cycle later, through a one-hot
select held in flops, and a dump that arrives for a register in its take cycle is no longer stored
in it (the drain bound proved by ``make formal`` excludes that case). The latch stream selects its
register the same way. A listing of every failing endpoint of the first run's netlist
(``report_checks`` with one path per endpoint, outside the make targets) found none outside the
collector, so the NH20 and loop engine paths that failed two runs ago still pass.

Register file alone
~~~~~~~~~~~~~~~~~~~

``make synth_unit UNIT=chp_regs`` gives 24,878 standard cells, 3,038 flops and three macros (the
shadow pages) on this tree, against the budget of 15,000. The same target gave 26,398 cells on the
tree before the channel state machines were folded into one channel table. The table splits the
figure by module.

.. list-table:: Register file by module (``make synth_unit UNIT=chp_regs``)
   :header-rows: 1

   * - Module
     - Standard cells
     - Flops
   * - ``chp_regs_channels`` (channel table)
     - 18,157
     - 2,198
   * - ``chp_regs_copy``
     - 2,341
     - 155
   * - ``chp_regs`` itself (sequencer buffer, page RAM port, PAIR bits)
     - 1,283
     - 301
   * - ``chp_regs_axi`` with its three queues
     - 1,041
     - 229
   * - ``chp_regs_windows``
     - 901
     - 73
   * - ``chp_regs_globals``
     - 571
     - 80
   * - ``chp_regs_decode``
     - 492
     - 0
   * - ``chp_ram_1p`` wrapper of the shadow pages
     - 83
     - 2

The register file is still over its budget, and the channel table is the reason. Each channel keeps
46 bits in flops: its commit and abort steps, the reports of the five units, one queued host commit,
one queued sequencer commit, the commit in progress, and its generation and task number. In one
cycle these are written for up to 18 different channels at once, by a host command, the sequencer
buffer, the copy engine's grant and end, a switch, a refusal, an abort report and the done and
acknowledgement ports of five units. A state word in a RAM with one read and one write a cycle
would serialize those events and move the completion of a commit, so the state stays in a flop
array, which at 2,208 bits is also below the size that goes to SRAM. The generation and task number
need two write ports, because a switch and an abort report of two channels can arrive in the same
cycle. Of the table's cells, 2,898 are buffers that ABC adds for fan-out.

Correlator units alone
~~~~~~~~~~~~~~~~~~~~~~

These figures come from ``make synth_unit`` on this tree, after the correlator's configuration
slots moved into a slot RAM. Area is the sum of the cell outlines, macros included.

.. list-table:: Correlator units at full size (``make synth_unit``)
   :header-rows: 1

   * - Unit
     - Standard cells
     - Flops
     - Macros
     - Area (µm²)
     - Budget (cells)
   * - ``chp_corr_slice`` (``UNIT=chp_corr_slice``)
     - 36,307
     - 6,054
     - 0
     - 650,983
     - 20,000
   * - ``chp_corr_slots`` (``UNIT=chp_corr_slots``)
     - 3,491
     - 493
     - 11
     - 601,658
     - none

The slice figure is that of the slice after its split into control, ring and working-copy modules.
Before the split the same target gave 37,784 cells and 6,047 flops, and before the slot RAM 51,281
cells, 6,939 flops and 796,317 µm². The slot RAM took 1,720,356 µm² of standard cells off the twelve
slices, and the slot store adds 601,658 µm², of which the eleven 1P 256x32 macros of the slot RAM
take 544,379 µm².

One slice
~~~~~~~~~

The figures below were taken on an earlier tree, before the acquisition engine, snapshot memory,
FEC unit and sequencer joined the build. They come from the synthesis and floorplan steps of the flow that ``make pnr`` runs
(``chp_l5_top``, one slice), read with ``syn/synth_report.tcl``. That run was started by hand with
the same configuration on a copy of ``rtl/`` and ``syn/`` and three cores, rather than through the
make target, and ``syn/synth_report.tcl`` was run on its results through the flow's ``run``
target. Area is the sum of the cell outlines in the LEF views, macros included.

.. list-table:: Synthesis of ``chp_l5_top`` with one slice (``make pnr``, synthesis step)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Flops
     - Area (µm²)
   * - ``corr``
     - 101,285
     - 0
     - 10,575
     - 1,553,843
   * - ``dma``
     - 41,435
     - 0
     - 12,349
     - 1,116,328
   * - ``fe``
     - 3,548
     - 0
     - 244
     - 45,037
   * - ``idu``
     - 112,194
     - 0
     - 13,636
     - 1,741,969
   * - ``loop``
     - 47,427
     - 1
     - 9,379
     - 1,030,185
   * - ``regs``
     - 6,222
     - 1
     - 989
     - 150,044
   * - ``timebase``
     - 6,589
     - 0
     - 1,445
     - 126,788
   * - ``reset_sync`` and top level
     - 7
     - 0
     - 2
     - 139
   * - Total
     - 318,707
     - 2
     - 48,619
     - 5,764,335

The setup figures are OpenSTA's on the synthesized netlist at the slow corner with an ideal clock.
No parasitics exist at this point, so OpenSTA takes wire capacitance from the default wire-load
model of the slow standard-cell Liberty file. The first figure is the netlist as synthesized, in
which high-fanout nets are still unbuffered. The second follows ``repair_design``, which buffers
those nets as the placement steps will, still without placement or wires.

.. list-table:: Setup at the slow corner with one slice (``make pnr``, synthesis step)
   :header-rows: 1

   * - Netlist
     - Worst slack (ns)
     - Total negative slack (ns)
     - Worst path
   * - As synthesized
     - −0.43
     - −2.79
     - ``core/regs/copy/arm`` (fan-out 137) to ``arm_nh20`` in the correlator slice
   * - After ``repair_design``
     - +1.74
     - 0
     - ``core/loop/sequencer/instruction`` through the multiplier of the loop engine

.. list-table:: Floorplan with one slice (``make pnr``, floorplan steps)
   :header-rows: 1

   * - Item
     - Value
   * - Die
     - 3,992 µm × 3,992 µm at 35 % core utilization
   * - Standard cells after floorplan repair
     - 352,773
   * - Macros placed, each with its own power grid inserted
     - 2
   * - Worst setup slack after floorplan repair, slow corner, before placement
     - +2.07 ns

The layout checks of ``make pnr`` (slack at both corners, router DRC and unrouted nets) have no
result yet, because no layout run has reached routing.

What was not run
----------------

- ``make synth`` ran once at full size on this tree. The dual-antenna build was not synthesized.
- ``make pnr`` was started once. Floorplan, macro placement, tap cells and the power grid
  completed, and global placement was still running when the run was stopped. At more than 350,000
  cells a layout takes far longer than that run had, so clock tree, routing, fill and
  ``syn/layout_report.py`` on real reports have not been run.
- The one-slice build is itself far over 40,000 cells. A layout that completes in a working day
  needs a smaller build or a unit-by-unit run, which this setup does not provide yet.
- ``syn/layout_checks.tcl`` and ``syn/layout_report.py`` were tried on the flow's own ``gcd``
  example with both corners, where they read the reports and failed on its negative setup slack
  as they should. They have not read a layout of this block.
- The dual-antenna build has only been read by the flow's first synthesis step, at both sizes,
  which resolved every listed macro. It has not been synthesized further or laid out.
- The synthesized netlist has not been simulated, neither in the top-level test nor from unknown
  values in Icarus.
- The power grid over the macros was inserted without warnings, but its connectivity was not
  checked with ``check_power_grid``, and KLayout DRC and LVS were not run.

Raipur-ATTN implementation
==========================

We synthesize the full-size ``rpa_top`` for ASAP7 at 450 MHz with the stock
OpenROAD flow scripts. The flow reads ``rtl/rpa.f`` with ``RPA_MACROS``
defined, so every RAM behind ``rpa_ram_1r1w`` becomes a tile of
``fakeregfile_64x64`` or ``fakeregfile_128x64`` macros. Synthesis sees the
macros as black boxes through their Liberty and LEF views, and the
simulation models in ``rtl/macros`` are not read.

``make synth`` runs synthesis, loads the netlist into OpenROAD and writes a
summary of area per unit, the inferred arrays and setup timing at the slow
corner (``synth_summary.txt`` and ``synth_paths.rpt`` in the reports folder
under ``build/synth``). The summary ends with the two checks, area under
50,000 um2 and at least 222 ps of setup slack before placement, and the
report step fails when a section is missing. ``make synth-unit UNIT=<unit>``
does the same for one unit in its flat-port wrapper under ``syn/units``,
against the unit's allocation. ``make synth-flat`` synthesizes the design
with every unit flattened and traces the paths that leave the front end's
descriptor store (see Descriptor path below). ``make pnr`` lays out units
one at a time (see Layout below). The targets need
``FLOW_HOME`` to point at the flow scripts, and none writes outside
``build``.

Flow settings
-------------

The design settings are in ``syn/config.mk``. Everything else is the
platform default.

- ``SYNTH_HDL_FRONTEND = slang`` reads the packages and interfaces as they
  are.
- ``SYNTH_ARGS = -noabc`` drops the generic ABC pass inside Yosys
  ``synth``. The flow maps the logic afterwards with its own ABC pass either
  way, and the first version measured less area and more slack with it.
- ``ABC_AREA = 1`` selects the flow's area script for that pass (see
  Settings measured below).
- ``DONT_USE_CELLS`` is the platform list plus ``DFFHQx4``, so flip-flops
  map to ``DFFHQNx1``. The platform sets the list after the design config
  is read, so the line carries ``override``.
- ``ADDER_MAP_FILE`` names ``syn/adders.v``. The flow runs ``extract_fa``
  on the generic netlist and maps every full adder it finds to an ``FAx1``
  cell (0.20 um2, with an inverter on each output), which is where the
  carry-save trees of the two arrays save most of their area. A full adder
  with a constant input stays plain logic, because the platform's map would
  use the half-adder cell, which is on the dont-use list. Adders written with
  ``+`` keep the flow's Kogge-Stone carry tree. A ripple carry written out
  bit by bit becomes a chain of ``FAx1`` cells, which is slower than the
  gates it replaces, so such chains stay off the deep paths.
- ``CORNER = WC`` maps and times at the slow corner (SS, 0.63 V, 100 C).
  ``CORNERS = WC BC`` loads the fast corner as well for hold checks in
  layout. Both corner library lists include the macro Liberty.
- ``SYNTH_KEEP_MODULES`` keeps the seven units as modules so that the area
  report splits by unit. Everything inside a unit is flattened.
- ``MACRO_PLACE_HALO = 2 2`` and ``GDS_ALLOW_EMPTY = fake.*`` are needed
  because the macros are abstracts with no layout.
- The layout settings follow the synthesis settings in the same file (see
  Layout below).

No array outside the RAM wrapper is inferred as a memory, so the flow's
default limit of 4,096 bits stands. The report lists every inferred array
over that size, and the list is empty.

Constraints
-----------

``syn/constraint.sdc`` holds one clock and the port delays. There are no
timing exceptions.

.. list-table::
   :header-rows: 1

   * - item
     - value
     - reason
   * - ``clk``
     - 2,222 ps
     - 450 MHz
   * - input delay, max
     - 667 ps
     - 30% of the period, for an APB or AXI partner that launches from a
       flop
   * - input delay, min
     - 50 ps
     - a short partner path, so that hold is checked at the boundary
   * - output delay, max
     - 667 ps
     - 30% of the period for the partner's input logic and setup
   * - output delay, min
     - 50 ps
     - a short partner path, as for inputs

The delays apply to every port except ``clk``, and ``rst_n`` is included.
The reset net fans out to every control flop and gets its buffer tree only
in placement, so before placement we judge timing on data paths. The report
lists paths that start at ``rst_n`` apart from the others.

Memories
--------

Every RAM goes through ``rpa_ram_1r1w``. The design has 79 macros.

.. list-table::
   :header-rows: 1

   * - unit
     - RAM
     - macros
   * - ``rpa_cmd_frontend``
     - read-side and compute-side descriptor stores
     - 8 x 128x64
   * - ``rpa_page_walker``
     - table entry buffer (four blocks)
     - 4 x 128x64
   * - ``rpa_kv_reader``
     - ROB data, K staging ring, V staging ring
     - 8 x 128x64, 16 x 64x64, 16 x 64x64
   * - ``rpa_score_unit``
     - query store (two jobs), output queue
     - 8 x 64x64, 2 x 64x64
   * - ``rpa_softmax``
     - score page buffer
     - 1 x 128x64
   * - ``rpa_value_acc``
     - P tile (two pages), accumulator rows
     - 8 x 64x64, 4 x 128x64
   * - ``rpa_merge_wb``
     - record and beat store
     - 4 x 64x64

Results
-------

``make synth`` with the settings above gave the figures below. Yosys took
35 minutes on a shared machine, and the design has 413,425 standard cells
and 79 macros. Areas are from the slow-corner Liberty, in um2, macros
excluded. The allocation of the total is the requirement, and those of the
units are our own split of it. The column "previous" is the previous
release, before the full-adder map and the rework of the two arrays, and
"first version" is the first synthesis, before the units were rebuilt for
area.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - of which flip-flops
     - allocation
     - previous
     - first version
   * - ``rpa_cmd_frontend``
     - 6,883
     - 796
     - 278
     - 1,000
     - 805
     - 737
   * - ``rpa_page_walker``
     - 12,293
     - 1,453
     - 472
     - 2,000
     - 1,664
     - 1,620
   * - ``rpa_kv_reader``
     - 25,282
     - 3,179
     - 1,366
     - 4,500
     - 3,194
     - 4,117
   * - ``rpa_score_unit``
     - 140,573
     - 14,924
     - 2,737
     - 18,500
     - 21,575
     - 33,820
   * - ``rpa_softmax``
     - 28,315
     - 3,189
     - 734
     - 5,500
     - 3,417
     - 5,058
   * - ``rpa_value_acc``
     - 170,813
     - 17,935
     - 2,853
     - 17,500
     - 19,509
     - 43,313
   * - ``rpa_merge_wb``
     - 29,265
     - 3,031
     - 425
     - 4,500
     - 3,238
     - 14,911
   * - total
     - 413,425
     - 44,506
     - 8,865
     - 50,000
     - 53,402
     - 103,577

The design is 5,494 um2 (11%) under the budget. The value accumulator is
435 um2 over its allocation and the other units are within theirs. Setup at
the slow corner, before placement, passes with a worst slack of +268 ps on
data paths and +656 ps from ``rst_n``, so every path keeps the 222 ps
margin. These figures have no wire parasitics and an ideal clock.

``make synth-unit`` gives each unit alone in its wrapper, where every port
carries the 30% port delay of the SDC. Some worst paths of these runs start
at a port and are slower than in the full design, where the same input
comes from a register or a macro (218 ps clock to output).

.. list-table::
   :header-rows: 1

   * - unit
     - area
     - worst slack, internal path
     - worst slack, port path
   * - ``rpa_cmd_frontend``
     - 790
     - +1,770
     - +875
   * - ``rpa_page_walker``
     - 1,695
     - +1,175
     - +664
   * - ``rpa_kv_reader``
     - 3,197
     - +598
     - +863
   * - ``rpa_score_unit``
     - 14,946
     - +260
     - +270
   * - ``rpa_softmax``
     - 3,430
     - +724
     - +513
   * - ``rpa_value_acc``
     - 17,904
     - +282
     - +17
   * - ``rpa_merge_wb``
     - 3,268
     - +671
     - +406

The five smaller units were run on the RTL and flow settings of the
previous release (their RTL is unchanged since, apart from the front end's
store read in every offer cycle), so their rows do not include the
full-adder map. The two array units were run on the current RTL and
settings.

The score array holds its own registered copies of the format flags, one
per group of two to four lanes, and of the Emax of each 16-lane block. Each
copy is an ``always_ff`` marked ``keep``, because Yosys would otherwise
merge flip-flops with the same input back into one. Without the copies ABC
buffered each flag as a chain of about 25 buffers to its hundreds of loads,
about 1.4 ns of the cycle.

Settings measured
-----------------

Each lever of the flow was measured once on the full design, on three
revisions of the RTL:

- A, the rebuilt units as first synthesized. Each run changes one setting
  against the flow defaults (Kogge-Stone adders, the speed script and the
  default flip-flop choice).
- B, revision A with the reorder buffer's per-job drop bits, registered
  score mode flags and the shared carry-save tree.
- C, the current RTL, with three-entry reader beat queues and the score
  array's timing work.

.. list-table::
   :header-rows: 1

   * - revision
     - run
     - area
     - worst slack
   * - A
     - flow defaults
     - 53,076
     - +264 ps
   * - A
     - ``ABC_AREA = 1``
     - 52,854
     - +313 ps
   * - A
     - ``SYNTH_OPERATIONS_ARGS = -booth``, no Kogge-Stone map
     - 53,922
     - +184 ps
   * - A
     - flip-flops on ``DFFHQNx1``
     - 51,439
     - +88 ps
   * - B
     - ``ABC_AREA = 1``, flip-flops on ``DFFHQx4``
     - 51,032
     - +43 ps
   * - B
     - ``ABC_AREA = 1``, flip-flops on ``DFFHQNx1``
     - 49,272
     - -19 ps
   * - B
     - ``ABC_AREA = 1``, flip-flops on ``DFFHQNx2``
     - 49,730
     - -19 ps
   * - C
     - ``ABC_AREA = 1``, flip-flops on ``DFFHQNx1``
     - 53,402
     - +406 ps
   * - D (kept)
     - C with ``syn/adders.v`` as ``ADDER_MAP_FILE``
     - 44,506
     - +268 ps
   * - C
     - ``make synth-flat``, every unit flattened
     - 67,379
     - +215 ps

The area script with ``DFFHQNx1`` flip-flops is the smallest setting, and
it is kept. The flip-flop choice does not move the worst path, which lies
in the score array in every run of revisions A and B. The ``-D`` clock
target that the flow hands to ABC has no effect on the area script. Three
runs of an intermediate C with ``ABC_CLOCK_PERIOD_IN_PS`` at 2,222, 2,600
and 3,000 ps gave the same area and slack.

The area script maps each unit for the delay of its own deepest path and
recovers area only on paths below it. Before the timing work the deepest
path of the score unit was its exponent maximum, seven comparison levels
in one stage. It missed the margin, but it let ABC map the lanes slowly and
small. With the flag copies and the maximum split over two stages, the
unit meets the margin with more than 500 ps to spare and grows by 4,600
um2, while the amount of logic hardly changes. A variant with one comparison level in stage 1 and
the Emax picked by three side-by-side comparisons was measured at 51,085
um2 and +201 ps, which misses the margin by 21 ps, so the deeper split was
kept.

The flat netlist of revision C is 26% larger than the hierarchical one and
misses the margin, so ``make synth`` keeps the units as modules. Revision D
is the current RTL with the full-adder map. On the way there the two array
units were measured alone (``make synth-unit``), in um2 and ps:

.. list-table::
   :header-rows: 1

   * - run
     - score unit
     - value accumulator
   * - reworked RTL, previous settings
     - 21,358, +242
     - 19,964, +385
   * - the platform's adder map (half-adder cells included)
     - 14,456, -590
     - 16,873, -1,874
   * - ``syn/adders.v``
     - 14,581, -161
     - 17,309, -1,312
   * - current RTL (prefix adders on the deep paths, more carry-save rows
       out of the score lanes, flag copies)
     - 14,946, +260
     - 17,904, +282

The slacks of the value accumulator are those of its internal paths (see
Results).

Area by structure
-----------------

We broke the two array units down by structure in ``make synth-unit`` runs
that keep every submodule of the unit as a module of its own (a design
config that includes ``syn/unit.mk`` and sets ``SYNTH_KEEP_MODULES``). Each
kept module is then mapped for its own deepest path, and constants no longer
cross module boundaries, so the kept total is larger than the unit
synthesized as one module. The tables compare the structures, and the last
row of each gives the unit as one module. Areas are in um2 at the slow
corner, macros excluded. "Before" is the RTL of the previous release with
the previous flow settings, "after" is the current RTL with the full-adder
map.

Score unit:

.. list-table::
   :header-rows: 1

   * - structure
     - before, um2
     - before, flip-flops
     - after, um2
     - after, flip-flops
   * - lanes (decode, products, alignment, stage 3 registers)
     - 9,765
     - 660
     - 7,664
     - 916
   * - carry-save trees of the lanes
     - 2,775
     - 0
     - 932
     - 0
   * - negative-lane count trees
     - 623
     - 0
     - 251
     - 0
   * - stage 4 carry-save trees
     - 628
     - 0
     - 271
     - 0
   * - exponent search with the stage 1 key row register
     - 2,846
     - 1,312
     - 2,889
     - 1,312
   * - array registers and selects (key rows, Emax and flag copies, stage 4 adders)
     - 1,171
     - 2,560
     - 1,150
     - 2,549
   * - query store control, row registers and selects
     - 2,749
     - 4,134
     - 2,645
     - 4,134
   * - rounding (two halves)
     - 349
     - 330
     - 323
     - 160
   * - scale multiply (two FP32 multipliers)
     - 1,632
     - 354
     - 920
     - 354
   * - control and queues
     - 123
     - 147
     - 123
     - 147
   * - total of the kept modules
     - 22,661
     - 9,497
     - 17,168
     - 9,572
   * - the unit as one module (``make synth-unit``)
     - 21,333
     - not recorded
     - 14,946
     - 9,386

Value accumulator (the alignment distances and exponent keys were modules of
their own before and are part of their parent now, so they are grouped with
it in both columns):

.. list-table::
   :header-rows: 1

   * - structure
     - before, um2
     - before, flip-flops
     - after, um2
     - after, flip-flops
   * - alignment distances and shifters, signed rows, sum registers
     - 6,439
     - 624
     - 7,343
     - 624
   * - lanes (operand and lane registers, decode, row select, specials, keys, group maxima, pack limits)
     - 6,714
     - 6,244
     - 6,870
     - 6,331
   * - lane product adders and 3P
     - 2,947
     - 0
     - 1,304
     - 0
   * - carry-save trees
     - 4,461
     - 0
     - 1,371
     - 0
   * - accumulator update (scale_add)
     - 2,754
     - 1,264
     - 2,793
     - 1,264
   * - rounding and normalization
     - 1,843
     - 1,152
     - 1,663
     - 728
   * - P tile (rotation, write steering)
     - 806
     - 4
     - 783
     - 4
   * - accumulator update control and operands
     - 449
     - 588
     - 449
     - 588
   * - control (job, issue, lane pipeline, merge)
     - 141
     - 252
     - 157
     - 308
   * - total of the kept modules
     - 26,553
     - 10,128
     - 22,732
     - 9,847
   * - the unit as one module (``make synth-unit``)
     - 19,571
     - 10,058
     - 17,904
     - 9,784

The breakdown before the changes pointed at the lanes, the carry-save trees
and the query row registers. Two rounds of RTL changes with the previous
flow settings (merged pipeline stages, fewer carry-save rows, query exponent
fields read apart, rounding in two stages instead of four in the score unit
and three in the value accumulator, no BF16 pair carry) moved neither unit
by more than 2% in ``make synth-unit``, because every change that shortened
a path let the area script map the rest of the unit faster. The saving came
from mapping the full adders of the carry-save trees and multipliers to
``FAx1`` cells (Flow settings). Carry chains written bit by bit then became
slow ``FAx1`` chains, so the lane distance, the value keys and the pack
limits use prefix adders, and the format flags of the value accumulator
have registered copies per element.

Worst paths
-----------

The ten worst paths with distinct start and end registers, from the
``make synth`` run. Depth counts cells, buffers included.

.. list-table::
   :header-rows: 1

   * - slack
     - depth
     - from, to
   * - +268
     - 56
     - value accumulator lane multiple to its product (``rpa_value_front.sv``)
   * - +285
     - 47
     - score format flag copy to a lane tree row (``rpa_score_lanes.sv``)
   * - +304
     - 50
     - value format flag copy to a pack limit (``rpa_value_front.sv``)
   * - +344
     - 36
     - value group reference to an aligned sum (``rpa_value_align.sv``)
   * - +370
     - 44
     - write-back lane operand to its aligned product (``rpa_wb_lanes.sv``)
   * - +413
     - 45
     - score constant injection to the scale multiplier sum row (``rpa_fp32_mul.sv``)
   * - +421
     - 42
     - score negative-lane count to the exact sum (``rpa_score_array.sv``)
   * - +489
     - 43
     - score job constant to the scale multiplier carry row (``rpa_fp32_mul.sv``)
   * - +497
     - 46
     - value rounding flag copy to a leading-zero count (``rpa_value_round.sv``)
   * - +511
     - 35
     - softmax exponent offset to its square (``rpa_softmax_exp.sv``)

Descriptor path
---------------

The compute job fields leave the front end's descriptor store through a
register, so no store macro output reaches the staging rings in the cycle
it is read. A flat run of the first version had failed on that path.
``make synth-flat`` checks it on a netlist with every unit flattened: it
follows every timing path through the 128 output pins of the compute-side
store macros and fails if one ends outside the front end, and it prints the
area and worst slack of the flat netlist. On revision C all of them (118
endpoints) end at the front end's ``compute_job`` register, the worst with
1,951 ps of slack.

Layout
------

We lay out the units one at a time, each alone in its flat-port wrapper
under ``syn/units`` and synthesized with the full-design settings.
``make pnr`` takes every unit in ``PNR_UNITS`` through the stock flow to
``finish``, runs ``syn/corners.tcl`` on the final database and prints one
row per unit with ``syn/pnr_summary.py``. ``make pnr-<unit>`` lays out a
single unit, and ``make pnr-report`` prints the rows again from earlier
runs. Every layout runs on two threads (``PNR_CORES``), ``make -j2 pnr``
runs two units at a time, and a unit works in ``pnr_<unit>`` under the
build folder.

The default list holds the five units under 40,000 cells. The score unit
and the value accumulator will be added to ``PNR_UNITS`` once their
redesign is in.

A unit passes when every net is routed, the detailed router leaves no
violation, and neither setup nor hold slack after extraction is negative at
WC or BC, with ``syn/constraint.sdc`` as it is. The flow's own report gives
the worst slack over both corners together, so ``syn/corners.tcl`` reads
the extracted parasitics, writes the worst slack of each corner and counts
the nets that have no wire (``6_corners.rpt`` in the reports folder). The
summary exits with an error when a unit misses the rule or when a report, a
section or a line is missing or cannot be parsed.

The layout settings are in ``syn/config.mk``, after the synthesis settings:

- ``CORE_UTILIZATION = 40`` and ``PLACE_DENSITY = 0.60``. The utilization
  includes the macros. The reader runs at 30%, because its 40 macros and
  their halos leave the macro placer no tiling at 40%.
- ``MACRO_PLACE_HALO = 4 4``, wider than the 2 um halo of the power grid.
  The register files have a dense column of M4 pins along each long edge,
  and the halo keeps tracks free for them.
- ``HOLD_SLACK_MARGIN = 20``. Hold is repaired to +20 ps in clock tree and
  global routing, because nothing repairs it after detailed routing.
- ``syn/hold_buffers.tcl`` raises the resizer's cap on new buffers from 20%
  to 60% of the instances (see below).

Hold at the ports
~~~~~~~~~~~~~~~~~

After clock tree synthesis the clock reaches the registers and macros of
the page walker 120 to 240 ps after the clock port at WC, while the SDC
lets an input change 50 ps after the edge. Every input bit that is
captured therefore needs a chain of hold buffers about one insertion delay
long, and the chain must cover both corners. The page walker writes the
256-bit table read data straight into its macros, which need 50 ps of
hold, and took 5,777 hold buffers. With the resizer's default cap it
stopped at 3,413 buffers and -77 ps, so the cap is raised for every unit.
The front end took 818.

Results
~~~~~~~

``make pnr-report`` printed the figures below from the runs of ``make
pnr-<unit>``. These layouts were synthesized before ``ADDER_MAP_FILE``
named the full-adder map, so their netlists are not those of the current
settings, and they have not been run again. Slacks are in ps after
extraction, areas in um2. The cell
count is taken after layout and includes tap cells, tie cells and the
buffers added by the flow. The run time adds up the flow steps from
synthesis to the corner report, on a machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - core area
     - utilization
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - router violations
     - unrouted nets
     - run time
     - peak memory
     - result
   * - ``rpa_cmd_frontend``
     - 11,131
     - 6,618
     - 43.0%
     - +425.0
     - +683.1
     - +76.9
     - +15.9
     - 0
     - 0
     - 0.65 h
     - 3.7 GB
     - pass
   * - ``rpa_page_walker``
     - 22,828
     - 6,565
     - 49.0%
     - +574.1
     - +1,077.4
     - +52.7
     - +22.4
     - 0
     - 0
     - 0.99 h
     - 5.2 GB
     - pass
   * - ``rpa_softmax``
     - 31,970
     - 9,255
     - 42.0%
     - +156.8
     - +553.5
     - +47.1
     - +3.1
     - 0
     - 0
     - 1.06 h
     - 7.8 GB
     - pass

The reader does not route. Its clock tree puts the clock at the
registers up to about 500 ps and at the macros up to 550 ps after the
clock port at WC, in a core of 43,000 um2. The macro branch alone has an
average sink wire of 295 um, so even the registered reorder-buffer data
needs hold buffers in front of its macros. Clock tree synthesis inserted
12,203 hold buffers and left +12.9 ps of setup slack on the path from the
issue state to ``cmd_ready``. Global routing then stops with 272 overflows
(GRT-0116) around the read data pins on the left edge, where the hold
buffers crowd together. The next step is a shorter clock insertion delay
for this unit, through the clock tree settings for macros or a placement of
the macros near the clock root, and it has not been tried.

The merge and write-back unit reached detailed routing but did not finish
it. The figures below are from the flow's metrics after global routing,
with the worst slack over both corners, and from the first pass of the
detailed router.

.. list-table::
   :header-rows: 1

   * - unit
     - hold buffers in clock tree synthesis
     - setup after global routing
     - hold after global routing
     - routing overflow
     - violations after the first router pass
   * - ``rpa_merge_wb``
     - 6,837
     - +9.9
     - +20.1
     - 0
     - not finished

In the merge and write-back unit the worst setup path runs from the
``head_tag`` input to the ``partial_ready`` output. The hold buffers that
this input needs for its registers lie on that path too, and the two port
delays leave it 889 ps, so little margin is left for routing. Since that
run ``partial_ready`` comes from a flip-flop in front of a two-entry skid
buffer, and the add request, the row read and the head state ready no longer
depend on an input port in the same cycle. The unit has not been laid
out again.

The score unit and the value accumulator have not been laid out. They are
far past 40,000 cells, and a layout at reduced size needs their lane count
as a parameter, which the RTL does not have yet.

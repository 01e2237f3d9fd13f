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
report step fails when a section is missing or either check is missed.
``make synth-unit UNIT=<unit>`` does the same for one unit in its flat-port
wrapper under ``syn/units``, against the unit's allocation, and only warns
on a missed check. ``make synth-flat`` synthesizes the design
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
- ``GDS_ALLOW_EMPTY = fake.*`` is needed because the macros are abstracts
  with no layout.
- The layout settings follow the synthesis settings in the same file (see
  Layout below).

No array outside the RAM wrapper is inferred as a memory, so the flow's
default limit of 4,096 bits stands. The report lists every inferred array
over that size, and the list is empty.

Constraints
-----------

``syn/constraint.sdc`` holds the clock, a virtual clock for the partners at
the ports, and the port delays. There are no timing exceptions.

On the chip, the flip-flops that launch into a unit's inputs and capture
its outputs sit on the chip's clock tree, which is balanced to the unit's
own sinks. We therefore time every port against the virtual clock
``clk_port``, with the same period and a source latency that stands for
the partner's insertion delay. The latency is a range, one pair of figures
for the whole design. Its minimum is no larger than the smallest median
insertion delay to flip-flops among the laid-out units, and its maximum no
smaller than the largest, both at WC after extraction (see Layout). OpenSTA
takes the early figure where it makes a check harder (hold at the inputs,
setup at the outputs) and the late one elsewhere (setup at the inputs, hold
at the outputs). ``syn/pnr_summary.py`` fails when a unit's median falls
outside the range.

.. list-table::
   :header-rows: 1

   * - item
     - value
     - reason
   * - ``clk``
     - 2,222 ps
     - 450 MHz
   * - ``clk_port`` source latency
     - 150 to 280 ps
     - partner insertion delay, brackets the unit medians
   * - ``clk`` ideal latency before clock tree synthesis
     - 215 ps
     - middle of the range, so that port paths see the partner range
       before the tree is built
   * - setup uncertainty
     - 20 ps
     - cycle-to-cycle jitter of the chip clock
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
   * - driving cell of every input but ``clk``
     - ``BUFx2_ASAP7_75t_R``
     - the output stage of a partner flop
   * - load of every output
     - 4 fF
     - a few gate inputs and a short wire on the partner side

The delays apply to every port except ``clk``, and ``rst_n`` is included.
The reset net fans out to every control flop and gets its buffer tree only
in placement, so before placement we judge timing on data paths. The report
lists paths that start at ``rst_n`` apart from the others.

Two points of the model are worth knowing:

- ``clk`` gets one ideal latency, not the range. OpenSTA would put the late
  figure of a range at the launch and the early one at the capture of every
  internal path, which takes the whole spread (130 ps) from each of them.
  With one figure the internal paths see no change, and the port paths of
  synthesis lose half the spread at most.
- The figures are WC figures and apply at BC too, where every tree is
  faster. BC hold at the outputs is therefore checked against a partner
  about a third later than it would be, which costs hold buffers in front
  of the outputs of the units with the shortest trees. We keep one pair, as
  the chip does, and report the hold buffers of each unit.

Memories
--------

Every RAM goes through ``rpa_ram_1r1w``. The design has 81 macros.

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
     - 8 x 64x64, 3 x 64x64
   * - ``rpa_softmax``
     - score page buffer
     - 2 x 128x64
   * - ``rpa_value_acc``
     - P tile (two pages), accumulator rows
     - 8 x 64x64, 4 x 128x64
   * - ``rpa_merge_wb``
     - record and beat store
     - 4 x 64x64

Results
-------

``make synth`` with the settings above gave the figures below on this
revision. The design has 448,093 standard cells and 81 macros. Areas are
from the slow-corner Liberty, in um2, macros excluded. The allocation of
the total is the requirement, and those of the units are our own split of
it (48,550 um2 in all). The column "previous" is revision caf004d, with
the floor to the score grid and the output weight rounded to FP32, and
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
     - 850
     - 796
     - 737
   * - ``rpa_page_walker``
     - 12,293
     - 1,453
     - 472
     - 1,700
     - 1,453
     - 1,620
   * - ``rpa_kv_reader``
     - 25,282
     - 3,179
     - 1,366
     - 3,250
     - 3,179
     - 4,117
   * - ``rpa_score_unit``
     - 155,278
     - 16,545
     - 2,930
     - 17,500
     - 16,452
     - 33,820
   * - ``rpa_softmax``
     - 33,711
     - 3,827
     - 861
     - 3,450
     - 3,827
     - 5,058
   * - ``rpa_value_acc``
     - 182,215
     - 19,453
     - 3,008
     - 18,500
     - 19,486
     - 43,313
   * - ``rpa_merge_wb``
     - 32,430
     - 3,474
     - 673
     - 3,300
     - 3,385
     - 14,911
   * - total
     - 448,093
     - 48,726
     - 9,588
     - 50,000
     - 48,577
     - 103,577

The design is 1,274 um2 (2.5%) under the budget. Against the previous
revision the score unit grew by 93 um2 with the K_SCALE normalizer and the
half bit and increment of its two scale paths, and the merge and write-back
unit by 89 um2 with its per-head weights held unpacked, 89 um2 of
flip-flops. The value accumulator, whose RTL did not change, came out 33
um2 smaller. The value accumulator (953 um2), the softmax (377 um2) and the
merge and write-back unit (174 um2) are over their own allocations, and the
other units are within theirs. Setup at the slow corner, before placement,
meets the 222 ps margin: the worst data path is +265 ps in the score unit,
from a second-half flag copy into the carry-save rows of the lanes, whose
aligned products are 31 bits wide, and the value accumulator's worst is
+338 ps, from a radix-4 multiple register through the select of a lane
product and its carry-select sum into the product register. The merge and
write-back unit's worst is +393 ps, through the weight operand of the
lanes into their aligned products. These figures have no wire parasitics,
an ideal clock and the 20 ps setup uncertainty of the SDC.

``make synth-unit`` gives each unit alone in its wrapper, where every port
carries the port delays of the SDC. Some worst paths of these runs start
at a port and are slower than in the full design, where the same input
comes from a register or a macro (218 ps clock to output). The figures
below are from the RTL and settings of this revision for the score unit,
the merge and write-back unit, the softmax and the value accumulator, and
of revision a8038b5, whose RTL of the other units is the same. The score unit and the value
accumulator are synthesized at the 32 lanes of their layout wrappers, and
their full-width figures are those of ``make synth`` above.

.. list-table::
   :header-rows: 1

   * - unit
     - lanes
     - cells
     - area
     - worst data path slack
   * - ``rpa_cmd_frontend``
     - 
     - 6,937
     - 804
     - +693
   * - ``rpa_page_walker``
     - 
     - 12,388
     - 1,464
     - +671
   * - ``rpa_kv_reader``
     - 
     - 25,465
     - 3,199
     - +577
   * - ``rpa_score_unit``
     - 32
     - 58,836
     - 6,263
     - +233 (port), +452 (internal)
   * - ``rpa_softmax``
     - 
     - 33,620
     - 3,820
     - +559
   * - ``rpa_value_acc``
     - 32
     - 53,468
     - 5,721
     - -73 (port), +469 (internal)
   * - ``rpa_merge_wb``
     - 
     - 32,596
     - 3,484
     - +369

The value accumulator's worst path at 32 lanes runs from the ``tile_whead``
input to the write masks of the P tile macros, 512 loads that synthesis
leaves unbuffered. In the full design the same signal comes from a softmax
register, and the path is met there. The score unit's worst path at 32
lanes runs from the ``query_tag`` input to the ``query_ready`` output
through the wrapper's port delays, and its worst internal path is the
lane tree path of ``make synth``. The merge and write-back unit is 184 um2
over its allocation here, because the two-entry skid buffer of the partial
link, the job field copies and the unpacked per-head weights added 442
um2.

The score array holds its own registered copies of the format flags, one
per group of two to four lanes, and of the Emax of each 16-lane block. A
lane pair has a second format flag copy for the significand selects in
front of its multipliers, so that the buffer tree of the flag's other loads
does not lie on the path through the multipliers. Each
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
   * - E (revision dd813b7)
     - D with the registered link readies and the constraints of this
       document
     - 44,953
     - +245 ps
   * - F (current)
     - E with the skid module, the value front rework and the W channel
       rule
     - 45,004
     - +273 ps
   * - E
     - ``make synth-flat``, every unit flattened
     - 62,830
     - +227 ps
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
``make synth`` run of this revision. Depth counts cells, buffers included.

.. list-table::
   :header-rows: 1

   * - slack
     - depth
     - from, to
   * - +265
     - 47
     - score second-half flag copy to a lane tree row (``rpa_score_lanes.sv``)
   * - +338
     - 46
     - value accumulator lane multiple to its product (``rpa_value_front.sv``)
   * - +393
     - 42
     - write-back lane weight operand to its aligned product (``rpa_wb_lanes.sv``)
   * - +420
     - 45
     - value rounding flag to a leading-zero count (``rpa_value_round.sv``)
   * - +421
     - 42
     - score negative-lane count to the exact sum (``rpa_score_array.sv``)
   * - +447
     - 47
     - value element register to a group reference (``rpa_value_front.sv``)
   * - +562
     - 46
     - softmax page sum register to its FP32 update (``rpa_fp32_scale_add.sv``)
   * - +578
     - 37
     - score group exponent maximum to an Emax copy (``rpa_score_array.sv``)
   * - +593
     - 12
     - softmax output side register to a P tile write mask (``rpa_value_tile.sv``)
   * - +594
     - 43
     - softmax rounding flag to the page sum (``rpa_softmax_sum.sv``)

The front's pack limit path (+223 ps on revision dd813b7) and the group
reference to an aligned sum (+292 ps there) are no longer among them.

Value accumulator front
~~~~~~~~~~~~~~~~~~~~~~~

Three paths of the front stayed close to the margin. The pack limit was
subtracted behind the key search, 53 cells from a format flag copy at 128
lanes. The live test of each probability significand sat in front of the 21
``FAx1`` stages of the lane product carry. In the alignment, one group reference register
drove the 16 distances of its group through two buffers and reached them
about 0.4 ns after the clock edge. We changed four things, none of which
moves a result bit or adds a cycle:

- The live bit of each token is formed as the tile is read and registered
  with the operands.
- The search adds the BF16 offset of a low-byte lane to both candidates of
  its last comparison, so the group reference leaves it through one select.
- The pack limit is formed from the registered group reference in the
  alignment stage, where it was only delayed before. A BF16 low-byte lane
  subtracts four more, because its reference carries the offset.
- The lane registers hold four copies of the group references, one for the
  distances of every four tokens. The copies carry ``keep``.

``make synth-unit UNIT=rpa_value_acc`` measured the unit before and after, at
the 32 lanes of the wrapper and at 128 lanes with ``VERILOG_TOP_PARAMS="Lanes
128"``. Slacks are in ps and depths in cells. The group reference row was
read with OpenSTA from the netlist of the same run, because the report lists
only one path per start and end register group.

.. list-table::
   :header-rows: 1

   * - path
     - 32 lanes, before
     - 32 lanes, after
     - 128 lanes, before
     - 128 lanes, after
   * - operand or format flag copy to the pack limit
     - +322, 48
     - removed
     - +284, 53
     - removed
   * - search to the group reference
     - +336, 46
     - +439, 45
     - +305, 42
     - +472, 47
   * - lane product
     - +318, 53
     - +340, 53
     - +224, 54
     - +292, 53
   * - group reference to an aligned sum
     - +295, 40
     - +526, 35
     - +271, 40
     - +510, 36
   * - area, um2
     - 5,155
     - 5,242
     - 17,885
     - 18,105

With the 24-bit probability the lane product sum grew to a ripple of 23
carry stages, about 1.4 ns of the cycle, and ``make synth`` gave +179 ps
there. The two radix-4 rows are now added by a carry-select adder: the low
20 bits ripple, and the top 8 bits ripple twice, once for each carry in,
and the low part's carry out picks one through AND-OR gates. Written as a
multiplexer, the select was moved into the carry chain by Yosys and the
single ripple came back (+166 ps in that run). The select costs about 340
um2 at 128 lanes and took the lane product to +338 ps in ``make synth``
and +469 ps in ``make synth-unit UNIT=rpa_value_acc`` at 32 lanes.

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
On revision E the trace gives the same result (118 endpoints, all at that
register, the worst with 1,931 ps of slack), and the flat netlist is
62,830 um2 with a worst slack of +227 ps, against 44,953 um2 and +245 ps
with the units kept, so ``make synth`` stays hierarchical.

Layout
------

We lay out the units one at a time, each alone in its flat-port wrapper
under ``syn/units`` and synthesized with the full-design settings.
``make pnr`` takes every unit in ``PNR_UNITS`` through the stock flow to
``finish``, runs ``syn/corners.tcl`` on the final database and prints one
row per unit with ``syn/pnr_summary.py``. ``make pnr-<unit>`` lays out a
single unit, and ``make pnr-report`` prints the rows again from earlier
runs. A layout runs on ``PNR_CORES`` threads (two by default), and a unit
works in ``pnr_<unit>`` under the build folder. The units over 30,000 cells
need up to about 16.6 GB each in detailed routing, so they should be run
one at a time.

The score unit and the value accumulator are laid out at a reduced size.
Each takes its lane count as a parameter (``Lanes``, 128 in the shipped
top), and the layout wrapper sets 32 lanes, the smallest count the
structure allows. A reduced unit is the same array with a quarter of the
lanes and a head dimension scaled with them. It keeps the control, the
queues and the macros of the full unit. It does not show the broadcast
wires of the query, key and probability rows across the full-width array,
nor the maximum tree over 128 lanes, which are the longest wires of the
full units. At 32 lanes each of the two units synthesizes to more cells
than any whole unit (see Results above), so no larger count was tried.

A unit passes when every net is routed, the detailed router leaves no
violation, and neither setup nor hold slack after extraction is negative at
WC or BC, with ``syn/constraint.sdc`` as it is. The flow's own report gives
the worst slack over both corners together, so ``syn/corners.tcl`` reads
the extracted parasitics, writes the worst slack of each corner, counts
the nets that have no wire and the hold buffers the resizer inserted, and
measures the clock insertion delay: the minimum, median and maximum over
flip-flops and the maximum over macros, at WC and at BC
(``6_corners.rpt`` in the reports folder). The summary exits with an error
when a unit misses the rule, when a unit's WC median lies outside the
partner latency range of the SDC, or when a report, a section or a line is
missing or cannot be parsed.

The layout settings are in ``syn/config.mk``, after the synthesis settings:

- ``CORE_UTILIZATION = 40`` and ``PLACE_DENSITY = 0.60``. The utilization
  includes the macros. The reader runs at 36%, because its 40 macros and
  their halos leave the macro placer no tiling at 40%.
- ``MACRO_PLACE_HALO = 4 4``, wider than the 2 um halo of the power grid.
  The register files have a dense column of M4 pins along each long edge,
  and the halo keeps tracks free for them.
- ``TAPCELL_TCL`` names ``syn/tapcell.tcl``, the platform's tap cell step
  with one change. Row segments narrower than 6 um are dropped, so no row
  is left between two macros that is narrower than the M5 stripe pitch
  (5.4 um) plus a stripe pair. Such a sliver can miss the VSS or VDD
  stripe. The reader's floorplan had 4 um slivers between most of its
  macro pairs, and the one at x = 71.6 to 75.5 um crossed no VSS stripe, so
  its tap and filler cells floated and the IR-drop analysis of the final
  report was skipped. With the rule, ``check_power_grid`` finds every
  shape of both nets connected on the reader's floorplan.
- ``IO_CONSTRAINTS`` names ``syn/clock_pin.tcl``, which places the clock
  pin before the pin placer runs (see Clock tree).
- ``CTS_CLUSTER_SIZE = 100`` and ``CTS_CLUSTER_DIAMETER = 120``, so that a
  leaf buffer drives up to 100 sinks within 120 um.
- ``HOLD_SLACK_MARGIN = 40``. Hold is repaired to +40 ps in clock tree
  synthesis and global routing, because nothing repairs it after detailed
  routing, and the estimated clock wires of those steps are slower than the
  extracted ones (see Clock tree). A path from a register to an output port
  loses 30 to 45 ps of hold slack at BC after extraction, because its
  slack follows the absolute insertion delay of its launching register.
- ``HOLD_SLACK_MARGIN = 70`` for the merge and write-back unit. Its add
  data outputs to the value accumulator come from the skid buffer of the
  partial link through one mux, and at the 40 ps margin they lost at least
  43 ps and ended at -3.6 ps at BC after extraction.
- ``HOLD_SLACK_MARGIN = 50`` for the softmax, which had ended 1.7 ps above
  zero BC hold after extraction at the 40 ps margin.
- ``HOLD_SLACK_MARGIN = 55`` for the KV read engine, whose output
  ``partial_data[127]`` had ended at -6.0 ps of BC hold after extraction
  at the 40 ps margin.
- ``HOLD_SLACK_MARGIN = 55`` for the value accumulator, whose output
  ``stage_addr[5]`` had ended at -2.3 ps of BC hold after extraction at
  the 40 ps margin.
- ``SETUP_SLACK_MARGIN = 30`` for the value accumulator; the other units
  repair setup to zero. Its worst path runs from a group reference
  register through the shift select of every lane product of a pair and
  the carry-save sum behind it, and at a zero margin it ended 3.4 ps short
  at WC after extraction.

- The front end may add up to 40% new buffers in clock tree synthesis and
  global routing (``syn/hold_buffers.tcl`` wraps ``repair_timing``). With
  the new tap rows its hold repair at clock tree synthesis stopped at the
  default cap of 20% (1,709 buffers) with 8.4 ps of BC hold left at its
  descriptor outputs. The softmax may add up to 30%, because at a 60 ps
  hold margin its repair stopped at the default cap (6,976 buffers). The
  KV read engine may add up to 40%, because its R data registers need long
  input chains at its 55 ps margin (8,858 hold buffers in clock tree
  synthesis). The other units keep the default cap.

The summary also reads the final report's log. A unit fails when the
report skipped extraction or the IR-drop analysis of VDD or VSS, when the
power grid analysis printed a warning or an error, or when the result of
either net is missing. The worst IR drop of the two nets is printed in
the row.

Full-width arrays
~~~~~~~~~~~~~~~~~

``make pnr-full-rpa_score_unit`` and ``make pnr-full-rpa_value_acc`` take
an array at its shipped 128 lanes (``FULL_LANES``) through the stock
flow's stages up to global routing, in ``pnr_full_<unit>`` under the build
folder, with the same settings and constraints as the 32-lane layouts.
``syn/grt_corners.tcl`` then times the global-routed database with
global-route parasitics at WC and BC and writes ``5_1_grt_corners.rpt``:
the worst slack per corner, the clock insertion delay, the hold buffer
count and the standard-cell count without tap cells. ``RPA_PATH_GROUPS``
(pairs of a name and a pin pattern) adds the worst path through each
named group of pins. Neither array has been run through these targets
yet.

Paths from port to port
~~~~~~~~~~~~~~~~~~~~~~~

A path from an input port to an output port of a unit takes both port
budgets, 739 ps of logic at WC under the constraints above, and grows with
the wiring of both partners. The readies of the softmax score link and of
the merge and write-back partial link are the registered readies of their
two-entry skid buffers (``rpa_skid``), and the merge's add request, row
read and head state ready come from registered state. A cone search on each
wrapper (Yosys, ``proc`` and ``flatten``, stopping at flip-flops and
memories) finds the paths that remain:

.. list-table::
   :header-rows: 1

   * - unit
     - from
     - to
     - reason
   * - front end, KV read engine, merge and write-back
     - ``rst_n``
     - ``pready`` and ``irq``, ``arvalid`` and ``rready``, ``awvalid``,
       ``wvalid`` and ``bready``
     - these outputs are forced low from the first reset edge, so that no
       port takes a transfer in reset
   * - merge and write-back
     - ``acc_etag``
     - ``acc_eready``
     - the end event is taken only with the job's own tag (one tag
       comparator)
   * - score unit
     - ``query_valid``, ``query_tag``, ``query_mark``
     - ``query_ready``
     - the query goes to the store slot of its tag, and the ready is that
       slot's state
   * - value accumulator
     - ``tile_*``, ``page_*``, ``compute_job_active``, ``compute_job_tag``
     - ``tile_ready``, ``page_ready``, ``stage_ren``
     - a P tile and a V page item are taken together, and the first strip
       read goes out in the same cycle
   * - value accumulator
     - ``page_slot``
     - ``stage_addr``
     - the staging row of that first read
   * - value accumulator
     - ``acc_arow``, ``acc_afresh``, ``acc_ren``
     - ``acc_aready``
     - a merge add waits while it meets a row update or a row read
   * - value accumulator
     - ``compute_job_tag``
     - ``acc_etag``
     - the end event carries the job's tag

The page walker and the softmax have none.

Clock tree
~~~~~~~~~~

Under the earlier constraints, which timed the ports against the ideal
clock edge, most of the hold buffering came from the constraints. Every
captured input bit needed a chain about one insertion delay long (5,777
buffers in the page walker, 12,203 in the reader). The partner clock of the
Constraints section removes that. What is left is the spread between the
units' own insertion delays, because one pair of figures must hold for all
of them.

We measured the reader's tree after clock tree synthesis on one placed
database with the flow's estimated parasitics (WC, median over flip-flops
and maximum over macros):

.. list-table::
   :header-rows: 1

   * - variant
     - flip-flops, median
     - macros, maximum
   * - flow defaults, clock pin where the pin placer put it (a corner), 30%
     - 463
     - 577
   * - smaller clock buffers only, or larger ones only
     - 431 to 500
     - 555 to 576
   * - macro clusters of two within 30 um
     - 417
     - 617
   * - clock pin at the middle of the south edge
     - 417
     - 532
   * - the same, leaf clusters of 100 within 120 um
     - 394
     - 506
   * - the same, 36% utilization
     - 369
     - 448
   * - the same, clock pin on M7 over the middle of the core
     - 281
     - 365

The tree itself is regular: about 45 ps per level of ``BUFx24`` at WC, six
levels for the reader's 4,700 flip-flops over 150 um, and a trunk from the
pin to the root of the tree. With the pin on the edge the trunk took 140 ps
(an unbuffered wire of about 100 um, 62 ps, and a root buffer driven with a
200 ps slew). Moving the pin over the middle of the core removes it. The
reader, the score unit and the value accumulator therefore take the clock
on an M7 pin at the center of the core (``RPA_CLOCK_PIN = center``), where
the chip tree can drop it. The smaller units keep the pin at the middle of
the south edge. The power grid uses M1, M2, M5 and M6, so M7 is free over
the core.

The estimated clock wires of clock tree synthesis are slower than the
extracted ones. The front end's median at WC was 223 ps after clock tree
synthesis and 176 ps after extraction, and the page walker's 218 and 176
ps. The medians that the partner range must bracket are those after
extraction, which the layout report prints.

Results
~~~~~~~

``make pnr-report`` printed the figures below from the runs of ``make
pnr-<unit>``. The score unit and the merge and write-back unit were laid
out on this revision, the KV read engine and the value accumulator on
revision caf004d, the softmax on revision 03ce800, and the front end and
the page walker on revision a8038b5. The RTL and settings of those five
units have not changed since, and ``make synth-unit`` gives the value
accumulator and the softmax the same cell counts and areas on this
revision as on those. Slacks are in ps
after extraction, areas in um2. The cell count is taken after layout and
includes tap cells, tie cells and the buffers added by the flow. The clock
column gives the insertion delay at WC after extraction in ps: minimum,
median and maximum over flip-flops, and the maximum over macros. The run
time adds up the flow steps from synthesis to the corner report, on a
machine shared with other layouts.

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
     - clock WC
     - hold buffers
     - run time
     - peak memory
     - result
   * - ``rpa_cmd_frontend``
     - 10,512
     - 6,662
     - 43.0%
     - +340.8
     - +545.7
     - +65.7
     - +15.6
     - 0
     - 0
     - 147/164/179/153
     - 1,995
     - 1.48 h
     - 3.6 GB
     - pass
   * - ``rpa_page_walker``
     - 15,135
     - 5,975
     - 43.0%
     - +544.9
     - +960.1
     - +54.9
     - +9.4
     - 0
     - 0
     - 142/162/178/146
     - 1,492
     - 1.21 h
     - 4.7 GB
     - pass
   * - ``rpa_kv_reader``
     - 45,487
     - 35,874
     - 40.0%
     - +403.0
     - +605.6
     - +52.5
     - +13.5
     - 0
     - 0
     - 221/254/315/248
     - 10,359
     - 2.63 h
     - 15.5 GB
     - pass
   * - ``rpa_score_unit`` (32 lanes)
     - 63,670
     - 22,060
     - 41.0%
     - +67.9
     - +470.1
     - +45.6
     - +11.0
     - 0
     - 0
     - 174/203/242/180
     - 1,999
     - 1.49 h
     - 15.9 GB
     - pass
   * - ``rpa_softmax``
     - 40,516
     - 10,929
     - 44.0%
     - +170.9
     - +933.9
     - +71.9
     - +9.8
     - 0
     - 0
     - 176/195/216/188
     - 5,641
     - 0.69 h
     - 9.6 GB
     - pass
   * - ``rpa_value_acc`` (32 lanes)
     - 58,006
     - 20,339
     - 41.0%
     - +75.7
     - +443.9
     - +63.2
     - +17.0
     - 0
     - 0
     - 178/204/234/179
     - 2,539
     - 1.60 h
     - 17.0 GB
     - pass
   * - ``rpa_merge_wb``
     - 40,170
     - 11,037
     - 45.0%
     - +191.7
     - +547.0
     - +65.9
     - +22.3
     - 0
     - 0
     - 177/202/225/221
     - 6,383
     - 0.89 h
     - 10.0 GB
     - pass

Every row passes, with the partner latency range of the SDC (150 to 280
ps) around the medians (162 to 254 ps at WC). The hold buffers that the old constraints needed at every captured
input are gone from the page walker (1,515 buffers, 5,777 before), and the
reader, whose 12,203 had blocked global routing under those constraints,
needed 4,907 at the 40 ps margin and 10,359 at its 55 ps margin. What is left is mostly BC
hold at the outputs of the units with short trees, as described under
Constraints.

- KV read engine, revision caf004d (RTL as on revision a8038b5), with hold
  repaired to 55 ps and up to 40% new buffers. It passes with +13.5 ps of
  BC hold, and setup and WC hold pass as before. Hold repair placed 8,858
  buffers in clock tree synthesis, which ended with its worst hold slack
  at +29.1 ps on the R error register, and 1,501 more after global
  routing, which left no hold path under 55.0 ps. Both IR-drop analyses
  ran (3.7 mV worst). The run took 2.63 hours on four threads, beside the
  value accumulator's layout runs, which waited at global routing while
  the reader routed, with 15.5 GB at peak. At the 40 ps margin, on
  revision a8038b5, the output ``partial_data[127]`` (a partial queue
  register, one AOI cell and the output buffer, timed against the
  partner clock at 280 ps) had ended at -6.0 ps of BC hold after
  extraction, after global routing had left it 38.2 ps. Two runs at 70
  ps did not reach global routing: the first stopped with OpenROAD error
  ODB-1200, because the hold repair took the SN output of a full-adder
  cell for a load of the same cell's CON net (the Liberty cell has an arc
  from CON to SN), and the second, with the CON nets of the 24 adder
  cells kept out of the repair, stopped at the default cap of 20% new
  buffers (7,030) with its hold repair stuck at -115.3 ps on the R data
  register ``r_data_q[147]``.
- Command front end, revision a8038b5. The first clock tree synthesis
  stopped at the resizer's buffer cap (see the settings). The second, from
  the same placement with the cap at 40%, passes with 1,995 hold buffers
  against 1,969 before.
- Score unit at 32 lanes, this revision, with the normalized K_SCALE and
  the rounding of its scale paths. It has 63,670 cells (63,753 on revision
  caf004d, 55,116 with the FP32 score) and ends at +67.9 ps of WC setup,
  the tightest of the units whose repair aims at zero (+88.1 ps on
  caf004d), and +11.0 ps of BC hold. Its worst IR drop is 22.3 mV. The run
  took 1.49 hours on four threads beside the merge and write-back unit's
  layout, a gate-level build and the test suite. Its detailed router was
  stopped for 33 minutes of that time, while the other router ran, to
  keep both within the 23 GB of the machine, and it peaked at 15.9 GB.
- Page walker, revision a8038b5. It passes as before, with 2,475 router
  violations after the first pass and none after the fourth, and BC hold
  rose from +6.7 to +9.4 ps.
- Softmax, revision 03ce800, with its page buffer in two macros and hold
  repaired to 50 ps with up to 30% new buffers. A first run at 60 ps
  stopped in clock tree synthesis at the default cap of 20% new buffers
  (6,976). The second passes with 5,641 hold buffers and +9.8 ps of BC
  hold, against +1.7 ps at the 40 ps margin on the previous RTL.
- Merge and write-back, this revision, with the per-head weights held
  unpacked. At the 70 ps hold margin it passes with 6,383 hold buffers
  (5,341 on revision a8038b5) and +22.3 ps of BC hold, and WC setup rose
  from +153.2 to +191.7 ps. Its worst IR drop is 9.3 mV. The run took
  0.89 hours on three threads, beside the score unit's layout, whose
  router was stopped while this one routed, and peaked at 10.0 GB. An
  earlier layout at the 40 ps margin had ended at -3.6 ps of BC hold on
  four bits of ``acc_adata``, launched by the entries of the partial
  link's skid buffer and passed through one mux to the port.
- Value accumulator at 32 lanes. The first run, with setup repaired to
  zero, routed cleanly and met hold at both corners, but ended 3.4 ps
  short of setup at WC on one endpoint. The path runs from a group
  reference register (``key_reference``) through the shift distance of
  the lane products of a pair, a decoded select buffered out to 32, 20, 20
  and 15 loads, and six full-adder cells of the carry-save sum into the
  sum register of ``g_pair[0].u_align``; global routing had estimated it
  at -1.2 ps. The second run repaired setup to 30 ps past zero for this
  unit only, on the same placement, and passes at +36.7 ps.
- Value accumulator at 32 lanes, revision caf004d, with the 24-bit
  probability and the carry-select lane products. The first run, at the
  40 ps hold margin, routed cleanly (15,926 router violations after the
  first pass, none after the sixth) and met setup at +55.3 ps (WC) and
  WC hold, but ended at -2.3 ps of BC hold on one output,
  ``stage_addr[5]``: a strip register, one hold buffer, an inverter, one
  ``AO32`` cell and the output buffer, timed against the partner clock at
  280 ps. Its hold repair after global routing had left no path under
  40.0 ps. That run took 2.85 hours beside the score unit's layout and
  other jobs, with 15.4 GB at peak. The second run repaired hold to 55
  ps for this unit and passes with +17.0 ps of BC hold and 2,539 hold
  buffers (1,942 before); WC setup rose to +75.7 ps. Its detailed
  routing ran on seven threads, restarted from the global-routed
  database after one minute on four, and the run peaked at 17.0 GB.
- Lane count of the two arrays. At 32 lanes the score unit and the value
  accumulator took 1.40 and 1.67 hours and 15.7 and 15.5 GB in their runs
  of revision dd813b7. A 64-lane
  wrapper would hold about twice the cells, and its router would need
  more memory than the 23 GB of the machine, so 32 lanes is the largest
  count laid out. This is an estimate from the 32-lane runs; no 64-lane
  layout was started.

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
against the unit's allocation. ``make pnr`` carries the full run on through
floorplan, placement, clock tree and routing. The targets need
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
- ``ADDER_MAP_FILE`` is empty, so adders keep the flow's Kogge-Stone carry
  tree instead of becoming chains of full-adder cells.
- ``CORNER = WC`` maps and times at the slow corner (SS, 0.63 V, 100 C).
  ``CORNERS = WC BC`` loads the fast corner as well for hold checks in
  layout. Both corner library lists include the macro Liberty.
- ``SYNTH_KEEP_MODULES`` keeps the seven units as modules so that the area
  report splits by unit. Everything inside a unit is flattened.
- ``MACRO_PLACE_HALO = 2 2`` and ``GDS_ALLOW_EMPTY = fake.*`` are needed
  because the macros are abstracts with no layout.
- ``CORE_UTILIZATION = 40`` and ``PLACE_DENSITY = 0.60`` are starting values
  for layout. They have not been tried yet.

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
29 minutes, and the design has 464,824 standard cells, of which 31,104 are
flip-flops (all ``DFFHQx4``, 11,300 um2), and 79 macros. Areas are from the
slow-corner Liberty, in um2, macros excluded. The run was made on the
rebuilt RTL before three late changes: the per-job drop bits of the reorder
buffer (16 flip-flops), a last timing revision of the score unit (registered
job tag and mode flags), and one shared carry-save tree module in place of
the value accumulator's own copy.
The unit runs of ``make synth-unit`` are listed beside it.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - of which flip-flops
     - allocation
     - alone (``make synth-unit``)
     - first version
   * - ``rpa_cmd_frontend``
     - 6,319
     - 842
     - 347
     - 1,000
     - 815, +919 ps
     - 737
   * - ``rpa_page_walker``
     - 13,330
     - 1,734
     - 589
     - 2,000
     - 1,574, +484 ps
     - 1,620
   * - ``rpa_kv_reader``
     - 30,943
     - 4,167
     - 1,992
     - 4,500
     - 4,131, +843 ps
     - 4,117
   * - ``rpa_score_unit``
     - 171,658
     - 18,800
     - 3,294
     - 13,500
     - 16,972, -19 ps
     - 33,820
   * - ``rpa_softmax``
     - 28,381
     - 3,584
     - 917
     - 5,500
     - 3,672, +393 ps
     - 5,058
   * - ``rpa_value_acc``
     - 182,942
     - 20,338
     - 3,666
     - 15,500
     - 22,759, +277 ps
     - 43,313
   * - ``rpa_merge_wb``
     - 31,250
     - 3,389
     - 532
     - 4,500
     - 3,396, +247 ps
     - 14,911
   * - total
     - 464,824
     - 52,854
     - 11,337
     - 50,000
     -
     - 103,577

The design is 2,854 um2 (6%) over the budget. The score unit and the value
accumulator are over their allocations by 5,300 and 4,800 um2, and the other
five units are within theirs. Setup at the slow corner, before placement,
passes with a worst slack of +313 ps on data paths and +725 ps from
``rst_n``, so every path keeps the 222 ps margin. These figures have no wire
parasitics and an ideal clock.

The same RTL before the rebuild, synthesized with the earlier settings,
came to 112,278 um2 with +84 ps (the first version with its 22-bit
probabilities).

Settings measured
-----------------

Each area lever of the flow was measured once on the full design, each run
changing one setting against the run with the flow defaults (Kogge-Stone
adders, the speed script and the default flip-flop choice).

.. list-table::
   :header-rows: 1

   * - run
     - area
     - worst slack
     - Yosys run time
   * - flow defaults
     - 53,076
     - +264 ps
     - about 55 min
   * - ``ABC_AREA = 1`` (kept)
     - 52,854
     - +313 ps
     - 29 min
   * - ``SYNTH_OPERATIONS_ARGS = -booth``, no Kogge-Stone map
     - 53,922
     - +184 ps (misses 222)
     - 58 min
   * - ``DFFHQx4`` excluded, so flops map to ``DFFHQNx1``
     - 51,439
     - +88 ps (misses 222)
     - 58 min

The four runs were made at the same time on one machine, so the run times
compare only roughly. The area script is the only setting that saves area
and keeps the 222 ps margin, so it is kept. The ``DFFHQNx1`` choice saves
1,637 um2 against the defaults but loses 176 ps, because most flops then
need an inverter on their output. Its combination with the area script has
not been measured.

Worst paths
-----------

The ten worst paths with distinct start and end registers, from the
``make synth`` run. Depth counts cells, buffers included.

.. list-table::
   :header-rows: 1

   * - slack
     - depth
     - from, to
   * - +313
     - 44
     - score unit job format register to a group maximum of the exponent
       search (``rpa_score_maxexp.sv``)
   * - +319
     - 49
     - score unit issue information to a lane tree row
       (``rpa_score_lanes.sv``)
   * - +368
     - 53
     - value operand register to a key reference of the exponent search
       (``rpa_value_front.sv``)
   * - +396
     - 43
     - value accumulator format register to a BF16 pair sum
       (``rpa_value_align.sv``)
   * - +398
     - 42
     - score constant injection to the scale multiplier carry row
       (``rpa_fp32_mul.sv``)
   * - +401
     - 50
     - value partial leading-zero count to its normalized partial
       (``rpa_value_round.sv``)
   * - +493
     - 10
     - softmax pair register to the running page maximum
       (``rpa_softmax_intake.sv``)
   * - +530
     - 42
     - accumulator update operand to its sum (``rpa_value_add.sv``)
   * - +593
     - 45
     - score constant to the second scale multiplier (``rpa_fp32_mul.sv``)
   * - +611
     - 36
     - value partial leading-zero count to the other partial of the pair
       (``rpa_value_round.sv``)

The compute job fields now leave the front end's descriptor store through a
register, so the path from the store macro to both staging rings that
failed in a flat run of the first version is gone by construction. A flat
synthesis to show it has not been run on the rebuilt design.

Layout
------

``make pnr`` runs the stock flow to routing with the same config and SDC.
At about 30,000 cells routed an hour, the full design is out of reach, so a
release layout will run the array units at reduced size or unit by unit.
That setup is not written yet.

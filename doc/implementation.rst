Raipur-ATTN implementation
==========================

We synthesize the full-size ``rpa_top`` for ASAP7 at 450 MHz with the stock
OpenROAD flow scripts. The flow reads ``rtl/rpa.f`` with ``RPA_MACROS``
defined, so every RAM behind ``rpa_ram_1r1w`` becomes a tile of
``fakeregfile_128x64`` macros. Synthesis sees the macros as black boxes
through their Liberty and LEF views, and the simulation model in
``rtl/macros`` is not read.

``make synth`` runs synthesis, loads the netlist into OpenROAD and writes a
summary of area per unit and setup timing at the slow corner
(``synth_summary.txt`` and ``synth_paths.rpt`` in the reports folder under
``build/synth``). ``make pnr`` carries the same run on through floorplan,
placement, clock tree and routing. Both targets need ``FLOW_HOME`` to point
at the flow scripts, and neither writes outside ``build/synth``.

Flow settings
-------------

The design settings are in ``syn/config.mk``. Everything else is the
platform default.

- ``SYNTH_HDL_FRONTEND = slang`` reads the packages and interfaces as they
  are.
- ``SYNTH_ARGS = -noabc`` drops the generic ABC pass inside Yosys
  ``synth``. The flow maps the logic afterwards with its own timing-driven
  ABC pass either way. We measured both settings on the full design (see
  Results) and keep ``-noabc`` because it gives less area, more slack and
  a shorter run.
- ``ADDER_MAP_FILE`` is empty, so adders keep the flow's Kogge-Stone carry
  tree instead of becoming chains of full-adder cells.
- ``CORNER = WC`` maps and times at the slow corner (SS, 0.63 V, 100 C).
  ``CORNERS = WC BC`` loads the fast corner as well for hold checks in
  layout. Both corner library lists include the macro Liberty.
- ``SYNTH_KEEP_MODULES`` keeps the seven units as modules so that the area
  report splits by unit. Everything inside a unit is flattened.
- ``SYNTH_MEMORY_MAX_BITS = 16384`` lets the score unit query register file
  map to flip-flops (see Memories).
- ``MACRO_PLACE_HALO = 2 2`` and ``GDS_ALLOW_EMPTY = fake.*`` are needed
  because the macros are abstracts with no layout.
- ``CORE_UTILIZATION = 40`` and ``PLACE_DENSITY = 0.60`` are starting values
  for layout. They have not been tried yet.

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
lists paths that start at ``rst_n`` apart from the others. After placement
the reset is timed like any other input.

Memories
--------

Every RAM goes through ``rpa_ram_1r1w``, which tiles it with 48
``fakeregfile_128x64`` macros in all.

.. list-table::
   :header-rows: 1

   * - unit
     - RAM
     - macros
   * - ``rpa_cmd_frontend``
     - read-side and compute-side descriptor stores
     - 6 + 2
   * - ``rpa_page_walker``
     - table entry buffer
     - 4
   * - ``rpa_kv_reader``
     - ROB data, K staging ring, V staging ring
     - 8 + 8 + 8
   * - ``rpa_softmax``
     - score page buffer
     - 1
   * - ``rpa_value_acc``
     - accumulator rows
     - 4
   * - ``rpa_merge_wb``
     - partial record store
     - 7

The flow refuses any inferred memory over 4,096 bits. One array outside the
wrapper exceeds it: ``beats`` in ``rpa_score_query_rf`` (64 x 256 bits). It is
meant to be flip-flops because a whole head row is read every cycle, but its
indexed write makes Yosys infer a memory with eight asynchronous read ports.
We raise ``SYNTH_MEMORY_MAX_BITS`` to its size, and the report lists every
inferred array over 4,096 bits so that no other one slips through. The
largest of the others is the 2 x 2,048-bit row buffer in ``rpa_score_fetch``,
exactly at the limit.

Results
-------

These figures were measured by ``make synth``. Several units have changed
since, so a new run will differ somewhat. Yosys took 50 minutes, and the
design has 772,963 standard cells and 48 macros. Areas are from the slow-corner Liberty, in um2, macros excluded.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - of which flip-flops
     - allocation
   * - ``rpa_cmd_frontend``
     - 5,413
     - 737
     - 304
     - 2,500
   * - ``rpa_page_walker``
     - 11,418
     - 1,620
     - 655
     - 2,000
   * - ``rpa_kv_reader``
     - 30,103
     - 4,117
     - 1,993
     - 3,500
   * - ``rpa_score_unit``
     - 253,975
     - 33,820
     - 11,867
     - 17,000
   * - ``rpa_softmax``
     - 37,664
     - 5,058
     - 1,760
     - 3,500
   * - ``rpa_value_acc``
     - 320,176
     - 43,313
     - 13,499
     - 15,000
   * - ``rpa_merge_wb``
     - 114,213
     - 14,911
     - 3,926
     - 3,500
   * - total
     - 772,963
     - 103,577
     - 34,004
     - 50,000

The design is about twice the 50,000 um2 budget. The score unit, the value
accumulator and write-back account for 92,000 um2 of it. Flip-flops alone
take 34,000 um2 (93,290 of them, all ``DFFHQx4``). The largest groups are
the value lanes and their alignment sums (20,448), the query register file
(16,384), the score array pipeline (10,428), the value strip and P tile
buffers (8,211 and 6,400), the write-back stream (6,216) and the score row
buffers (4,151).

Two cell choices make the design larger than the cell areas used for the
allocation suggest:

- Yosys maps every flop to ``DFFHQx4`` (0.36 um2) rather than ``DFFHQNx1``
  (0.29 um2), because it prefers a cell without an inverted output. Forcing
  ``DFFHQNx1`` on ``rpa_score_norm`` alone gave 1.5% more area, since most
  flops then need an inverter, so we leave the mapping as it is.
- The platform excludes every ``xp`` size (for example ``NAND2xp5`` and
  ``XOR2xp5``) to ease pin access, so the next size up is used.

Setup at the slow corner, before placement, passes with a worst slack of
+342 ps on data paths and +674 ps from ``rst_n``. No endpoint fails. These
figures have no wire parasitics and an ideal clock, so the margin (15% of
the period) is what placement and the clock tree may use up.

We ran the same RTL with two other settings to choose the flow options.
Without ``-noabc`` the design is larger and slower. A flat run, with no unit
kept as a module, shows that keeping the units costs 2% of area. It also
fails on the compute job path described below.

.. list-table::
   :header-rows: 1

   * - run
     - area
     - worst slack
     - failing endpoints
     - Yosys run time
   * - units kept, ``-noabc`` (``make synth``)
     - 103,577
     - +342 ps
     - 0
     - 50 min
   * - units kept, empty ``SYNTH_ARGS``
     - 111,298
     - +36 ps
     - 0
     - 63 min
   * - flat, ``-noabc``
     - 101,497
     - -88 ps
     - 40
     - 66 min

Worst paths
-----------

The ten worst paths with distinct start and end registers, from the
``make synth`` run. Depth counts cells, buffers included.

.. list-table::
   :header-rows: 1

   * - slack
     - depth
     - from, to
     - logic
   * - +342
     - 26
     - compute descriptor store (``rpa_cmd_frontend.sv``) to the V staging
       ring read address (``rpa_kv_reader_stage.sv``)
     - job format decode, a chain of 22 buffers for its fanout, and the
       strip address in ``rpa_value_strip.sv``
   * - +446
     - 35
     - accumulator read data (``rpa_value_update.sv``) to the write-back
       multiplier (``rpa_wb_stream.sv``)
     - FP32 unpack and half products, stage 1 of ``rpa_fp32_mul.sv``
   * - +452
     - 36
     - write-back multiplier product to result
     - round and specials, stage 3 of ``rpa_fp32_mul.sv``
   * - +462
     - 38
     - merge term adder operands to sum (``rpa_wb_merge.sv``)
     - order, align and add, stage 2 of ``rpa_fp32_scale_add.sv``
   * - +465
     - 35
     - accumulator update operands to sum (``rpa_value_update.sv``)
     - order, align and add, stage 2 of ``rpa_fp32_scale_add.sv``
   * - +478
     - 37
     - weight product to result (``rpa_wb_weight.sv``)
     - round and specials, stage 3 of ``rpa_fp32_mul.sv``
   * - +487
     - 35
     - value lane magnitude to output sum
     - last stage of ``rpa_align_sum.sv``
   * - +491
     - 34
     - group maxima to alignment shifts
     - stage 3 of ``rpa_score_maxexp.sv``
   * - +495
     - 37
     - weight operand to a lane partial product (``rpa_wb_round.sv``)
     - significand product of stage 2, with the weight register shared by
       all lanes after Yosys merged the copies
   * - +505
     - 34
     - tile head select (``rpa_value_acc.sv``) to lane exponents
     - P tile head select and the exponent add in ``rpa_value_lanes.sv``

The compute job fields leave the descriptor store macro in
``rpa_cmd_frontend.sv`` without a register and fan out to the score, value
and reader staging address logic. ABC buffers that net as a chain of 22
buffers in the kept run and of 31 in the flat run, where the path fails by
up to 88 ps at 40 read address pins of the K and V staging rings. Placement
will replace the chain with a tree, but the net still starts at a macro
output (218 ps clock to output) and crosses the die to both staging rings in
one cycle. A register after the macro, or a registered copy of the job
fields in each unit, removes the risk.

Apart from this path, the worst stage keeps +446 ps in the kept run and
+292 ps in the flat run, so no unit has logic too deep for 450 MHz.

Layout
------

``make pnr`` runs the stock flow to routing with the same config and SDC.
At about 30,000 cells routed an hour, the full design is out of reach, so a
release layout will run the array units at reduced size or unit by unit.
That setup is not written yet.

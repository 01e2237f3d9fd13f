Raipur-ATTN known issues
========================

Every failing test, missed target, feature not yet built and weakness found
by reasoning is listed here with its reason. None of them fails CI. A release
needs every feature and no known data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - Standard-cell area is 53,402 um2 against 50,000
     - Measured by ``make synth`` with the flow's area script and
       ``DFFHQNx1`` flip-flops, the smallest setting that keeps 222 ps of
       slack (+406 ps). Two attempts were made: the rebuild of the score
       unit, the value accumulator, the staging rings and the write-back
       (52,854 um2 with +313 ps, a margin that did not hold on the next
       revision), then the flip-flop choice, three-entry reader beat queues
       and the score array's timing work. The smallest area measured is
       49,272 um2, on the revision before the timing work, with -19 ps. The
       area script maps each unit for the delay of its own deepest path, so
       the 4,600 um2 that the score unit gained when its deepest path was
       cut to meet the margin came from faster mapping of the lanes, not
       from new logic (Raipur-ATTN implementation, Settings measured). The
       score unit and the value accumulator are over their allocations
       (next two items), and the other five units meet theirs.
   * - Score unit over its allocation
     - 21,575 um2 in ``make synth`` against 13,500.
       ``make synth-unit UNIT=rpa_score_unit`` gives 21,333 um2 with every
       internal path above +500 ps. The lanes take about 8,100 um2 at the
       area-oriented mapping of the earlier revision, the two 2,048-bit
       query row registers and their selects about 2,800, and the exponent
       search about 2,100. A variant with a one-level first stage of the
       exponent search came to 19,258 um2 in the full design but missed the
       margin by 21 ps.
   * - Value accumulator over its allocation
     - 19,509 um2 in ``make synth`` against 15,500. Three unit runs of an
       earlier revision gave 22,278, 21,884 and 22,759 um2. Each of the 128
       lanes forms a 22 x 4-bit product and shifts it over a 34-bit window
       before a carry-save tree, about 140 um2 a lane. Narrower lane
       products would change the numerics and the accuracy figures, so
       they were not taken.
   * - Layout and gate-level checks not run
     - ``make pnr`` (routing, DRC, setup and hold at both corners) has not
       been run, and the synthesized netlist has not been simulated from X
       in Icarus. The setup slack figures are from synthesis without wire
       parasitics.
   * - Accuracy bound has no guarantee for arbitrary cancellation
     - The error of an output element is the per-token error of its
       probabilities and scores times its cancellation ratio. At ratios
       above about 10^5 the FP32 rounding of the score alone can reach 4
       BF16 ulp, whatever the probability width. The random suites of
       ``make test`` pass the bound, but a vector set rich in such elements
       would not.
   * - Proofs cover the reorder buffer and the staging ring only
     - ``make formal`` proves the reorder buffer (4 slots, 2 IDs, 2-beat
       bursts) and the staging ring at full size (slot ownership, placement
       of every write). The issue stage, and the rule that a consumer issues
       its last read of a slot by the cycle after the page item handshake,
       are checked by simulation and bound assertions only.
   * - Proofs read the RAM wrapper with a holding read port
     - The reorder-buffer and staging-ring proofs read the RAM wrapper
       through ``read_slang``, which defines ``SYNTHESIS``, so the proofs
       see a read port that keeps its data while the read enable is low.
       Reliance on held read data is caught by simulation only.
   * - ``REFUSED`` saturation is tested only at unit level
     - Reaching 2^32 refused doorbells takes too long at the top level, so
       the front-end unit test presets the counter.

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
   * - Standard-cell area is 103,577 um2 against 50,000
     - Measured by ``make synth`` on an earlier revision of the RTL. The
       score unit (33,820), the value accumulator (43,313) and write-back
       (14,911) are far over their allocations. No area lever has been
       applied yet: alignment window width, 128-lane pipeline registers,
       probability width, strip and row buffers, and the write-back lanes.
   * - Timing after the probability widening is not re-measured
     - The +342 ps of ``make synth`` predates the 22-bit probabilities.
       Standalone flow runs of single stages since then put the value lane
       multiply stage (tile and strip select, then the probability times
       value multiply) near -500 ps and the rounding stage of the 16-lane
       aligned sum near -90 ps. Those runs time the stage from its module
       ports, so they may be pessimistic, but both stages need an extra
       register or a split before layout.
   * - Descriptor store output crosses the die unregistered
     - The compute-job fields leave the front end's descriptor macro
       without a register and reach the K and V staging read addresses in
       one cycle. It passes with the units kept as modules (+342 ps) but
       fails by up to 88 ps at 40 endpoints in a flattened synthesis. The
       fields need a register after the macro.
   * - Query register file is inferred as a memory
     - ``beats`` in ``rpa_score_query_rf`` (64 x 256 bits) is meant to be
       flip-flops but Yosys infers a memory, so ``syn/config.mk`` raises
       ``SYNTH_MEMORY_MAX_BITS`` to 16,384. The array should be written as
       packed registers and the setting removed.
   * - Layout and gate-level checks not run
     - ``make pnr`` (routing, DRC, setup and hold at both corners) has not
       been run, and the synthesized netlist has not been simulated from X
       in Icarus. The setup slack of +342 ps is from synthesis without wire
       parasitics.
   * - Accuracy bound has no guarantee for arbitrary cancellation
     - The error of an output element is the per-token error of its
       probabilities and scores times its cancellation ratio. At ratios
       above about 10^5 the FP32 rounding of the score alone can reach 4
       BF16 ulp, whatever the probability width. The random suites of
       ``make test`` pass the bound, but a vector set rich in such elements
       would not.
   * - Short jobs leave the read port idle between jobs
     - The walker takes one job at a time and waits one block-table round
       trip before the first page of each job. A stream of one-page jobs
       therefore runs well below the port target. The targets, measured on
       4,096-token jobs, are met.
   * - Reciprocals are computed one head at a time
     - The normalized output waits about 30 cycles per head for its
       reciprocal, about 250 cycles at G = 8 at the end of every job.
   * - Reorder-buffer proof covers the buffer only
     - The SymbiYosys proof covers the reorder buffer at 4 slots, 2 IDs and
       2-beat bursts, with reset only at the start. The issue stage and the
       staging rings are checked by simulation and their bound assertions.
   * - Mutants M06 and M23 survive without a proof
     - Both are equivalent by reasoning (the reasons are in
       ``dv/mutants/open.tsv``), but no eqy proof closed them and the two
       allowed waivers are taken by M10 and M26. ``make mutants`` reports
       them as known issues and does not fail on them.
   * - ``REFUSED`` saturation is tested only at unit level
     - Reaching 2^32 refused doorbells takes too long at the top level, so
       the front-end unit test presets the counter.

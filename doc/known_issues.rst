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
   * - Full-width arrays not taken through global routing
     - The full-width arrays, which must run alone on the machine, have
       not been taken through global routing (``make
       pnr-full-rpa_score_unit``, ``make pnr-full-rpa_value_acc``). Their
       layouts are at 32 lanes.
   * - Partner latency range wider than the unit medians
     - The range of 150 to 280 ps was set before the layouts and brackets
       medians of 162 to 254 ps at WC over the seven units. A tighter pair would need fewer hold
       buffers at the outputs of the small units and at the inputs of the
       reader, and needs another round of layouts.
   * - Hold slack after extraction is thin at BC
     - Global routing estimates the clock wires slower than they extract,
       so a path from a register to an output port loses 30 to 45 ps of
       hold slack at BC after extraction, and nothing repairs hold after
       detailed routing. The units that pass at a 40 ps repair margin end
       between +9.4 and +15.6 ps of BC hold, the softmax ends at +9.8 ps at
       a 50 ps margin, the KV read engine and the value accumulator at
       +13.5 and +17.0 ps at 55 ps after -6.0 and -2.3 ps at 40 ps, and the
       merge and write-back unit at +22.3 ps at 70 ps after its first
       layout ended at -3.6 ps at 40 ps. A
       hold repair on the extracted parasitics after routing, which the
       flow does not run, would remove the dependence on the margin. One
       larger hold margin for every unit would also replace the own
       settings of the merge and write-back unit, the softmax, the KV read
       engine and the value accumulator (and the value accumulator's setup
       margin), but needs every layout run again.
   * - Three units over their area allocations
     - In ``make synth`` the value accumulator has 19,453 um2 against the
       18,500 um2 of our own split, the softmax 3,827 against 3,450 and the
       merge and write-back unit 3,474 against 3,300. The first two grew
       with the 24-bit probability, the value accumulator also with the
       carry-select adders of its lane products, and the third with the
       skid buffer of the partial link, the job field copies and the
       unpacked per-head weights. The design is 48,726 um2 against 50,000.
   * - Gate-level checks are zero-delay on one engine and one seed
     - ``make gate`` runs seven jobs of every kind on the synthesized
       netlist and a reset from an unknown state, both zero-delay without
       SDF. Two engines on one memory, a reset in mid-traffic, interrupts
       and the full queue run on the RTL only.
   * - Memory model cannot tell two jobs apart on one burst
     - An AR carries no job tag, so when a job closed by a read error still
       lists the burst that a later job reads next (neighbouring pieces of a
       split sequence share pages), the model gives the burst to the later
       job. A closed job that read exactly that burst again would not be
       caught.
   * - Accuracy bound has no guarantee for arbitrary cancellation
     - The error of an output element is the per-token error of its
       probabilities times its cancellation ratio, and the FP32 page sums
       and accumulators round at 2^-24 whatever the probability width. The
       accuracy tests pass the bound with a worst element of 1.28 BF16 ulp
       at a ratio of 3.6e5, but an element with a larger ratio can land
       beyond 4 ulp.
   * - Proofs of the bus masters and the front end have limits
     - The AR side proof runs the issue stage with a reorder buffer of 4
       slots and 2 IDs, so the bound of 32 outstanding bursts and 8 IDs is
       proved only at that size (the issue stage sees the slot count only
       through the free flag and the slot's ID). It assumes the first row of
       a page command at or before its last. The APB proof reads whether the
       oldest entry is done, and the completion and busy events, from the
       design. The order tasks of the queue proof close by induction at
       depth 1, so a fault in the order logic that shows only after the
       20 cycles of its bounded check ends as a failed induction step
       without a trace. The rule that a consumer issues its last read of a
       staging slot by the cycle after the page item handshake is checked by
       simulation and bound assertions only.
   * - Proofs read the RAM wrapper with a holding read port
     - The reorder-buffer, staging-ring, AR side, APB and queue proofs read
       the RAM wrapper through ``read_slang``, which defines ``SYNTHESIS``,
       so they see a read port that keeps its data while the read enable is
       low. Reliance on held read data is caught by simulation only.
   * - Same-cycle meetings rest on repeated runs
     - ``top-rules`` places a ``JOB_STATUS`` or ``IRQ_STATUS`` read, a W1C
       clear or an ``IRQ_ENABLE`` write in the completion cycle of a job
       by timing it against a dry run of an identical job after a reset.
       Every run matched its dry run on the offset of the last write
       response and the rise of ``irq``, which supports but does not prove
       that the meeting took place in the cycle intended.
   * - Sign of a zero accumulator is not observable
     - Every output element passes a multiply in which an exact zero gives
       +0, so a fault in the sign of a -0 accumulator row would pass every
       test.
   * - Two queued jobs writing one output area are not tested
     - The memory model takes a write burst by address and cannot tell
       which job wrote it, so jobs whose outputs overlap are never queued
       together.
   * - Score count of a failed job is checked as a bound
     - The interface specification lets a job ended by a read error add at
       most the ``CNT_SCORE`` amount of a clean job, and the tests check
       only that bound, not the exact count.
   * - ``REFUSED`` saturation is tested only at unit level
     - Reaching 2^32 refused doorbells takes too long at the top level, so
       the front-end unit test presets the counter.
   * - Partner latency of the port timing model is one pair for both corners
     - The source latency of the partner clock (150 to 280 ps) brackets the
       units' median insertion delays at WC and applies at BC too, where
       every tree takes about half its WC delay. BC hold at the outputs is
       therefore checked against a later partner than the chip would have,
       which adds hold buffers in front of the outputs of the units with
       the shortest trees. The model errs on the safe side, and the buffer
       counts are in the layout report.
   * - Array layouts are reduced-size
     - The score unit and the value accumulator are laid out at 32 lanes of
       128. Their broadcast wires across the full-width array and the
       maximum tree over 128 lanes are not in any layout, and the
       full-width units are timed only in ``make synth``, without wires.

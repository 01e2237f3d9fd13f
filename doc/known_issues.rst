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
   * - Standard-cell area is 52,854 um2 against 50,000
     - Measured by ``make synth`` on the rebuilt design with the flow's
       area script, the best of the settings measured that keeps 222 ps of
       slack. The score unit and the value accumulator are over their
       allocations (next two items), and the other five units meet theirs.
       Flip-flops mapped to ``DFFHQNx1`` save a further 1,637 um2 but lose
       the slack margin, and their combination with the area script has
       not been measured.
   * - Score unit over its allocation
     - 18,800 um2 in ``make synth`` against 13,500. Six unit runs of
       ``make synth-unit UNIT=rpa_score_unit`` went from 19,153 to 16,972
       um2. The lanes alone take about 8,100 um2, the two 2,048-bit query
       row registers and their selects about 2,800, and the exponent search
       about 2,100. The unit run alone (with 30% of the period taken by
       input delays at its ports) also misses the 222 ps margin, by 241 ps
       at its best (-19 ps), on the exponent maximum and the first tree
       stage, while the full design meets the margin at +313 ps.
   * - Value accumulator over its allocation
     - ``make synth-unit UNIT=rpa_value_acc`` gives 22,759 um2 against
       15,500 after three attempts (22,278, 21,884 and 22,759 um2; the last
       one meets the slack). Each of the 128 lanes forms a 22 x 4-bit
       product and shifts it over a 34-bit window before a carry-save tree,
       about 140 um2 a lane. Narrower lane products would change the
       numerics and the accuracy figures, so they were not taken.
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
   * - RAM models hold their read data
     - Both macro models and the behavioural array keep the read data while
       the read enable is low. Every unit re-reads instead of relying on
       this, but a unit that did rely on it would not be caught in
       simulation.
   * - Mutant M35 survives without a proof
     - The reset value of a score pipeline bit (``info_4_second``) is
       equivalent by reasoning (the reason is in ``dv/mutants/open.tsv``),
       but neither a test that kills it nor an eqy proof exists. Both
       waivers are taken (M26, M37). ``make mutants`` reports it as a known
       issue and does not fail on it.
   * - ``REFUSED`` saturation is tested only at unit level
     - Reaching 2^32 refused doorbells takes too long at the top level, so
       the front-end unit test presets the counter.

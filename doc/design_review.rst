Raipur-ATTN design review
=========================

The architecture was reviewed before any RTL by reviewers who had only the
requirements and the plan. Each finding below was worked through as a
concrete case, the plan was fixed, and the fix is part of the
specification. A second review of the plan added the cases marked S. Later
changes were reviewed the same way: R for the rebuilt arrays, C for the
code, A for the area rework, B for the registered link readies, the
lane-count parameters and the port timing model of the layout, and L for
the layouts of the last four units and the coverage that followed, H for
the bug hunt from the specification at the limits, the errors and the mode
changes, P for the release cleanups and the layouts that followed, and N
for the precision of scores and probabilities. The last column names the
test or run that covers each case.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - ROB data and staging built from one-port banks. Beats of two IDs
       interleave, writes and reads collide on a bank, and the in-order
       release gets one cycle in two, so the port stalls near 67% busy.
     - high
     - ROB data, K staging and V staging each use one-read one-write
       macros (``rpa_ram_1r1w``), one write and one read every cycle.
     - ``top-perf_port`` with the memory model interleaving beats of
       different IDs
   * - 2
     - Two V staging slots at FP8, d = 128, G = 8. V of page n is held for
       about 2.7 page periods, so V of page n + 2 blocks the ROB head and
       the page period grows to 141 to 160 cycles.
     - high
     - Staging rings of page slots sized by the job's page size (4 slots at
       FP8, d = 128), a V slot freed after its last strip read, and a
       double-buffered P tile.
     - ``top-perf_mult`` (FP8, d = 128, G = 8, 4,096 tokens; d = 64
       reported)
   * - 3
     - A job with an empty attended range issues no page, so nothing marks
       its end, or it writes the previous job's accumulators. A merge that
       skips the empty partial then adds onto stale accumulators.
     - high
     - Every job sends END (or ABORT) down every stream. Per-head empty
       bits, and the first contribution overwrites m, l and the
       accumulators. A merge ignores records with l = 0.
     - ``top-corners`` (empty range between two jobs), ``top-split_merge``
       (window masking every score, merge after non-zero accumulators)
   * - 4
     - SLVERR on a block-table, query or partial-record burst sends the
       abort down the K and V streams only, and the walker, the query
       loader and the merge input hang.
     - high
     - The abort marker goes on all five release streams, and the walker
       ends the job's range at once on the failure notice.
     - ``top-errors`` (table, query and key bursts)
   * - 5
     - Job A's failed slots are freed while their bursts are still on the
       bus, and A's late beats land in job B's slots. A one-bit job tag
       also blames the wrong job when several short jobs are in flight.
     - high
     - A slot is freed only after its last beat has arrived and been
       released or dropped, and the job tag is the queue index everywhere.
     - ``top-errors``, ``top-random`` (several short jobs in flight),
       ROB proof (``make formal``)
   * - 6
     - Power-of-two rescale by exponent subtraction turns a NaN into a
       finite number, wraps the exponent for large shifts, and ceil of
       plus infinity has no integer value.
     - high
     - One rule for exceptional values: NaN or plus-infinity scores poison
       the head, the rescale is folded into a single IEEE rounding with
       saturated shifts, and infinities and NaNs pass unchanged.
     - ``top-corners`` (NaN and infinity in keys and values, one score far
       above the others), softmax and value accumulator unit tests
   * - 7
     - G = 3, d = 64: fixed 8-beat bursts write 512 bytes of a 384-byte
       output and overwrite the next buffer.
     - high
     - The last read or write burst is shortened, and bursts end at
       256-byte boundaries.
     - ``top-corners`` (G odd, d = 64, writes outside the output
       asserted against)
   * - 8
     - A merge normalized like an attention job applies ``V_SCALE`` twice.
     - high
     - A merge applies no value scale.
     - ``top-split_merge`` with ``V_SCALE`` other than 1
   * - 9
     - Standard-cell area of the plan's first count is 52,000 to 54,000
       um2 against 50,000.
     - high
     - Lane mapping simplified, window width set from the error budget,
       storage in one-read one-write macros, and a list of area levers.
     - ``make synth``: 103,577 um2, still over the budget and listed in
       the known issues
   * - 10
     - Value lanes mapped as tokens x heads x elements leave every
       accumulator row holding one element of eight heads, so write-back
       needs a transpose buffer.
     - medium
     - Lanes take 16 tokens x 8 consecutive elements of one head, so a row
       holds 8 elements of one head in output order.
     - value accumulator unit test over every G, output order checked by
       the scoreboard
   * - 11
     - Copy 0 is reset in mid-traffic while sharing memory with copy 1, and
       its pre-reset responses land in the new job.
     - medium
     - The interconnect port of a copy is reset with it. The memory model
       has a reset per port.
     - ``top-reset``
   * - S1
     - A failed job completes while 31 of its bursts are outstanding. A new
       job takes the same queue entry, and the late error responses mark
       the new job failed, so it never completes.
     - high
     - The ABORT marker leaves the ROB only after every slot of the job has
       received its last beat, and the job completes only after its ABORT.
     - ``top-errors`` (error responses on every later burst of the failed
       job, entry reused by the next job)
   * - S2
     - Staging slots of two page sizes overlap when a BF16, d = 128 job
       follows an FP8, d = 128 job, and the new job's V overwrites a live
       V page of the old one.
     - high
     - A page of another size waits at the ROB head until its ring is
       empty.
     - ``top-corners`` (FP8, d = 128, G = 8, 48 tokens, then BF16,
       d = 128, G = 1, one token)
   * - S3
     - Query and output alignment were unstated, and a packed layout lets a
       burst cross a 4 KiB boundary.
     - medium
     - Query and normalized output addresses must be 128-byte aligned, and
       every burst ends at the next 256-byte boundary.
     - ``top-corners`` (d = 64, G = 7, buffers packed at 896 bytes)
   * - S4
     - A doorbell reuses a completed entry before software has read its
       error code.
     - medium
     - An entry stays occupied until software retires it, and a full queue
       refuses the doorbell.
     - front end unit test, ``top-errors``
   * - S5
     - Flushing FP32 results below the normal range to zero gives an error
       of 128 BF16 ulp for a value of 2^-126.
     - high
     - Every FP32 and BF16 result keeps gradual underflow.
     - ``top-corners`` (one BF16 token with V = 2^-126), arithmetic unit
       tests

Area revision
-------------

The first full synthesis came to about twice the area budget, so the score
unit, the value accumulator, the staging rings and write-back were replanned
around a stationary query, register-file macros for every array and lanes
sized for FP8 operands. The revised plan was reviewed in the same way before
its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - The value lanes see only the probability. A masked token's stale V
       (NaN left by an earlier job, or power-up contents of a partly filled
       slot) must contribute zero, while an attended token whose
       probability underflowed to zero must still pass a NaN in its V. One
       zero probability cannot give both.
     - high
     - Every P tile entry carries an attended bit. A clear bit gives exactly
       zero and stays out of the exponent maximum and the flags. An attended
       token with a zero probability passes NaN, and an infinite V gives an
       infinity of its sign, as in an exact attention.
     - ``top-stale_staging`` (NaN rows after a NaN job in all four page
       geometries, first job after reset over tokens [0, 17)),
       ``top-underflow``, value accumulator unit test
   * - R2
     - The exponent sum and a 7-level maximum over 128 sums take about two
       stages at 450 MHz, so at most two lane register stages before the
       tree cannot hold.
     - medium
     - Lanes carry their narrowest form (the key or value operand) through
       the stages of the maximum search and multiply in the stage before
       alignment.
     - ``make synth-unit`` of the score unit and the value accumulator
   * - R3
     - Start and drain were budgeted with the old write-back. At FP8,
       d = 128, G = 8 they come to about 1,000 cycles, and a stream of short
       jobs pays the drain on every job.
     - medium
     - Budget restated (steady state about 93% for the 90% figure), and the
       short-job claim limited to compute faster than the port.
     - ``top-perf_mult`` measured over the whole job with the write-back
       tail, ``top-perf_port`` stream of 64-token jobs (reported)
   * - R4
     - At FP8 with d = 64 the score unit emits heads h and h + 1 of one
       token together. A score buffer or P tile laid out one head per row
       takes both writes in one macro, and the softmax falls to one
       probability a cycle.
     - medium
     - The score page buffer holds heads 2p and 2p + 1 of one token in one
       word, and the P tile layout puts heads h and h + 1 of one token in
       different macros.
     - softmax unit test at two scores a cycle, ``top-perf_mult`` at FP8,
       d = 64, G = 8 (reported)
   * - R5
     - A descriptor error that completes at once would complete long before
       a job queued ahead of it.
     - low
     - A descriptor error completes in queue order when it reaches the
       compute side.
     - ``top-queue_order`` (descriptor errors behind a 4,096-token job)

Code review
-----------

A reading of the RTL, the tests and the known issues after the first landing
found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - The multiplier figure was the engine's own counter, so a counter
       that counts the wrong events would still meet the target.
     - medium
     - The testbench counts cycles from doorbell to interrupt itself,
       derives the row products from the job geometry, and requires
       ``CNT_SCORE`` to match exactly.
     - ``top-perf_mult``, ``top-perf_port``
   * - C2
     - The walker waited one block-table round trip at every job start, so
       short jobs left the port idle.
     - medium
     - Block-table reads run one job ahead, and the score unit's query
       store holds the next job's query.
     - walker unit test, ``top-perf_port`` stream of 64-token jobs
   * - C3
     - Two mutants survived with no proof and both waivers were taken.
     - low
     - The rebuild removed both lines. Their rows left the table and a new
       draw took their place.
     - ``make mutants``
   * - C4
     - The reorder buffer proof was the only one, while the staging rings
       change their ownership rules in the rebuild.
     - medium
     - A proof of the staging ring at full size that no live slot is
       written, that every page is freed exactly once and that the ring is
       empty before a page of another size is written (k-induction,
       unbounded), and that every write lands where the layout puts it
       (unbounded). Each property is also concurrent SVA in the ring's
       bound checker.
     - ``make formal`` (``stage_ownership``, ``stage_placement_linear``,
       ``stage_placement_skewed``)
   * - C5
     - The score link was checked from both ends by two checkers with the
       same port list.
     - low
     - One link checker, ``rpa_score_link_chk``, bound once at the
       softmax. It cannot be bound to the interface itself, because the
       interface carries no clock and slang refuses a module instance
       inside an interface.
     - every unit and top-level test that runs the softmax
   * - C6
     - The queue order of a descriptor error had no top-level test.
     - low
     - See R5.
     - ``top-queue_order``

Area rework review
------------------

The area rework of the score unit and the value accumulator changed the
stage order of both arrays and the BF16 value numerics. A reviewer who had
not written it got the requirements, the numerics and the microarchitecture
text, and worked the cases below through them.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - The value maximum search zeroed only tokens that are "not live", a
       term the text did not define. Read one way, an attended token with
       an underflowed probability and a large finite value (2^100) sets the
       group maximum, and a token with P = 2^21 and value 2^-100 is shifted
       past the window, so the partial is +0 instead of 2^-100.
     - medium
     - The text defines the lanes that take part in the search (attended,
       non-zero probability, finite non-zero value). NaN and infinity
       flags come from every attended token. The RTL already did this.
     - value accumulator unit test, ``top-underflow``,
       ``top-stale_staging``
   * - A2
     - The score stage list described one Emax and one joined sum. At FP8
       with d = 64 the two heads of a pair share the array, so a head near
       2^-60 next to one near 2^0 would lose its score.
     - low
     - The text states that each half then has its own Emax and is summed
       and rounded apart. The RTL already did this.
     - score unit test (all listed geometries), ``top-corners`` (odd G)
   * - A3
     - The first text of the BF16 d = 128 row held two reads in stage 2 at
       once, which needs a second key row register or a bubble on every
       row (at most 67% busy).
     - low
     - The second read takes the pair maxima of the first into its free
       lanes, so no second search register is needed, and the first read
       waits one cycle in the key row copy that stage 2 already has.
     - ``top-perf_mult`` BF16, d = 128 (reported), score unit test
   * - A4
     - The text did not say where the low BF16 half is aligned. Forming it
       at the FP8 position and shifting the sum right by four gives
       2,097,153 where the numerics give 2,097,152 (P = 2^21 + 1, M = 1,
       shift 5).
     - low
     - The text states that the low half is shifted four places further
       than the high half, and the two are joined with no further
       truncation.
     - value accumulator unit test (BF16 partials with dropped carries are
       counted and required), model self-test ``unit-model``
   * - A5
     - The unit allocations add up to 53,500 um2, not 50,000, so the
       design fits only while the five smaller units stay near their
       measured 12,300 um2.
     - low
     - The split was redrawn to 48,550 um2 in all (front end 850, page
       walker 1,700, KV read engine 3,250, score unit 17,500, softmax
       3,450, value accumulator 18,500, merge and write-back 3,300), and
       the synthesis report checks each unit against it.
     - ``make synth``
   * - A6
     - No timing was shown for the merged value stages, whose budget is
       close to a full cycle.
     - low
     - Measured by ``make synth-unit`` and ``make synth`` on the final RTL.
     - ``make synth``
   * - B1
     - With ``partial_ready`` taken from a flop, the merge still reaches an
       output from input ports in the same cycle: ``head_tag``,
       ``head_mark`` and ``head_valid`` through the head abort and the
       discard of the merge to ``acc_avalid``, and ``compute_job_tag`` and
       the record count as well. The path from port to port was moved, not
       removed, and it leaves 739 ps of logic under the port timing model.
     - medium
     - The discard comes from a flop copy of the head abort, and the record
       count and the tag are compared against copies taken at job start.
     - ``unit-writeback`` (head-state ABORT while a body row waits on the
       accumulator), ``make pnr-rpa_merge_wb``
   * - B2
     - The Constraints section still described one clock and four port
       delays, without the partner clock, its latency range, the single
       ideal latency of ``clk``, the uncertainty, the driving cell and the
       load, so the budgets that a layout is judged against could not be
       read from it.
     - low
     - The section gives every item with its reason, the 739 ps budget of
       a path from port to port and the reason for one figure on ``clk``
       (a range there costs every internal path 130 ps).
     - Document review, ``make pnr``
   * - B3
     - The lane-count checks of the score unit and the value accumulator
       are elaboration-time ``$fatal`` and ``$error``. Verilator reports
       both as warnings, and the simulation flags carry ``-Wno-fatal``, so
       a unit build at 48 lanes elaborated and ran.
     - low
     - The simulation flags make ``USERERROR`` and ``USERFATAL`` errors.
       A 48-lane value accumulator now stops the build.
     - ``make lint`` and every simulation build
   * - L1
     - The merge and write-back unit drives ``acc_adata`` from the entries
       of the partial link's skid buffer through one mux. At the 40 ps hold
       margin of the flow, four of these outputs ended at -3.6 to -0.2 ps
       of BC hold after extraction, against a partner clock at the late
       end of its range.
     - medium
     - Hold repair to 70 ps for this unit (``syn/config.mk``); the port
       timing model is unchanged.
     - ``make pnr-rpa_merge_wb``
   * - L2
     - The value accumulator's path from a group reference register
       through the shift select of a pair's lane products into the
       carry-save sum ended 3.4 ps short at WC after extraction, with
       setup repaired to zero in clock tree synthesis and global routing.
     - medium
     - Setup repair to 30 ps past zero for this unit (``syn/config.mk``);
       the clock and the RTL are unchanged.
     - ``make pnr-rpa_value_acc``
   * - L3
     - The merge's ready for data beats after the last record of the
       partial stream was never driven by a test, so a merge that hangs
       or takes such a beat as data would not have been caught.
     - low
     - A write-back unit case sends three all-ones (NaN) beats after the
       records of a merge; the merged output must match the model and the
       stream must reach its marker.
     - ``unit-writeback``
   * - H1
     - The write master raised ``m_axi_wvalid`` only after the AW
       handshake of the burst. AXI4 forbids a master to wait for
       ``awready`` before it drives W, and a slave that holds ``awready``
       until it sees ``wvalid`` or ``wlast`` hangs the engine.
     - high
     - A burst's beats are allowed from the edge that raises its AW
       request. The interface specification gives the rule (AXI writes),
       and the write-back checker and unit testbench count a burst from
       the first cycle of its request. With the old write master the
       ``wvalid`` case hangs until the cycle watchdog stops it.
     - ``top-rules_aw_after_w``, ``top-rules_aw_after_wlast``,
       ``unit-writeback`` (its slave holds ``awready`` until ``wvalid`` in
       a third of its bus phases)
   * - H2
     - After a read error, the memory model closed every read of the job
       one queue place back instead of only the table reads of the job
       that reads ahead of it, so a legal page burst of a failed job after
       a later job's read-ahead was reported as an order fault.
     - low (testbench)
     - The model closes only the reads that the read-ahead rule names.
     - ``unit-tb_mem`` (a scenario that fails on the old rule),
       ``top-error_soak``
   * - H3
     - The specification left open the APB wait states, what a reset does
       to an access in progress and to a DOORBELL in its cycle, which
       outputs are low from the first reset cycle, whether ``rready`` and
       ``bready`` are high in the first cycle after reset, which events
       ``CNT_CLEAR`` loses, the window that ``CNT_CYCLES`` counts, and the
       order of a completion against an ``IRQ_ENABLE`` write in one cycle.
     - medium
     - Each rule is now exact in the interface specification (Clock and
       reset, Ports, Registers, Interrupts, AXI reads, AXI writes).
     - ``top-rules``
   * - H4
     - A write to a read-only register, descriptor bits above a field's
       width, a read error on one beat of a burst, the NaN flag and the
       score count of a failed job, and the reach of the float64 bound
       with saturated maxima and non-finite scales were not specified.
     - low
     - Rules added to the interface specification (Ports, Descriptor,
       Registers, Job queue and status) and the numerics specification
       (Accuracy). The RTL already followed them.
     - ``top-bus_edges``, ``top-modes``, ``top-error_points``,
       ``top-numerics_extremes``
   * - P1
     - The softmax score link and the merge partial link each built the
       same registered-ready skid buffer by hand around ``rpa_fifo``, and
       their readiness rule sat in two unit checkers.
     - low
     - One module, ``rpa_skid``, with a close input for the softmax's job
       and marker terms, and its own bound checker. Both units keep their
       port behaviour cycle for cycle (a formal equivalence run of the old
       and new logic, not kept in the repository, passed by induction).
     - ``unit-softmax``, ``unit-writeback``, top-level tests
   * - P2
     - The value accumulator's front set the worst path of ``make synth``
       (+223 ps against the 222 ps margin), from the front's format flag
       copy to its pack limit register, with the product path at +237 ps.
     - medium
     - Live bits formed while the tile is read, the BF16 offset applied
       before the last key comparison, the pack limit formed one stage
       later from the registered group reference, and four copies of the
       group references, one per four tokens. No stage or cycle was added.
     - ``make synth-unit UNIT=rpa_value_acc`` at 32 and 128 lanes
   * - P3
     - The score unit stopped an illegal lane count with ``$fatal`` and
       the value accumulator with ``$error``.
     - low
     - Both use ``$fatal``, and ``make elab`` requires Verilator, slang and
       Yosys to reject both units at 48 lanes with the unit's own message.
     - ``make elab``
   * - P4
     - The reader's floorplan left row slivers of about 4 um between
       macros. The one at x = 71.6 to 75.5 um crossed no VSS stripe, so its
       tap and filler cells floated and the final report skipped its
       IR-drop analysis.
     - medium
     - Tap cell insertion drops row segments narrower than 6 um, one M5
       stripe pitch and a stripe pair, and the layout summary fails a unit
       whose final report skipped extraction or an IR-drop analysis.
     - ``make pnr-rpa_kv_reader``, ``make pnr-report``
   * - P5
     - With the new tap rows, the front end's hold repair in clock tree
       synthesis stopped at the resizer's cap of 20% new buffers, 8.4 ps
       short at its descriptor outputs.
     - low
     - The front end may add up to 40% new buffers in clock tree synthesis
       and global routing (``syn/hold_buffers.tcl``).
     - ``make pnr-rpa_cmd_frontend``
   * - P6
     - The KV read engine's layout ended at -6.0 ps of BC hold on the
       output ``partial_data[127]`` after extraction at the 40 ps hold
       margin, and repairs at 70 ps stopped before global routing (an
       OpenROAD error on a full-adder cell, then the buffer cap).
     - medium
     - The reader's hold is repaired to 55 ps with up to 40% new buffers
       (``syn/config.mk``, ``syn/hold_buffers.tcl``).
     - ``make pnr-rpa_kv_reader``
   * - P7
     - The value accumulator's layout with the 24-bit probability ended at
       -2.3 ps of BC hold on the output ``stage_addr[5]`` after extraction
       at the 40 ps hold margin.
     - medium
     - The value accumulator's hold is repaired to 55 ps
       (``syn/config.mk``).
     - ``make pnr-rpa_value_acc``
   * - N1
     - Normalized BF16 jobs at d = 64 put output elements beyond 4 BF16 ulp
       at cancellation ratios from about 3,000: a 12-token job from an
       integer recipe writes an element 7.2 ulp off, Gaussian jobs reach
       36 ulp, and keys with one dominant channel leave 99.80% within 2
       ulp. Scores were aligned with 8 guard bits and rounded to FP32 three
       times before the exponent, and the probability came from a 22-bit X
       and a 22-bit P with a quadratic polynomial.
     - high
     - The score sum keeps 15 guard bits and stays exact, and a 32-bit job
       constant scales it into a fixed-point score with 24 fraction bits.
       X is exact, and P has 24 bits from a 28-bit table and a cubic
       polynomial, rounded once.
     - ``make top-accuracy_recipe top-accuracy_gaussian
       top-accuracy_channel unit-model unit-score unit-softmax``
   * - N2
     - Two 24-bit probabilities with their attended and zero bits need 68
       bits, more than the 64-bit word of a P tile macro, which would
       double the tile's macros.
     - low
     - The tile stores the leading one of the significand implicitly, and
       a zero probability keeps its attended bit in the exponent field.
     - ``make unit-value``
   * - N3
     - ``make synth`` left status 0 when the standard-cell area or the
       setup margin was missed, so a check that failed read as passing.
     - medium
     - The synthesis report exits non-zero on a missed area or margin of
       the full design.
     - ``make synth``
   * - N4
     - With the 24-bit probability, ``make synth`` missed the 222 ps setup
       margin: +179 ps in the value accumulator, where the lane product
       summed its two radix-4 rows in a ripple of 23 carry stages, and
       +216 ps in the score lanes, where a pair's format flag reached the
       significand selects of its multipliers through six buffers.
     - medium
     - A carry-select lane product adder (top 8 bits rippled for both
       carries, picked by AND-OR gates), and a format flag copy per lane
       pair for the multiplier operand selects. No stage or cycle was added.
     - ``make synth``, ``make unit-value unit-score``
   * - N5
     - A subnormal ``K_SCALE`` went into the job constant with its
       significand as it stands, so C_sig kept only a few significant bits
       and every score of the job came out up to 0.4% too small. A job at
       2^-149 wrote 5.18 ulp from float64.
     - medium
     - The K_SCALE decode normalizes the significand and lowers the
       exponent to match, and C_sig is rounded to nearest (numerics,
       Scores).
     - ``top-accuracy_subnormal_k``, ``unit-score``, ``unit-model``
   * - N6
     - The score was the floor of V, so tiny scores of opposite signs went
       to 0 and -2^-24 and got probabilities that differed in the last bit.
       Two tokens with exactly cancelling values wrote 2^-25 where float64
       gives zero.
     - medium
     - V is rounded to the nearest integer with ties up, through one bit
       more in S4 and an increment in S5 of the scale path (numerics,
       Scores).
     - ``top-accuracy_tiny_scores``, ``top-numerics_extremes``,
       ``unit-score``
   * - N7
     - The output weight ``V_SCALE * recip(l)`` was rounded to FP32, so a
       subnormal ``V_SCALE`` left it on the subnormal grid. At 2^-149 and
       l = 2 it rounded to zero and the job wrote zeros.
     - medium
     - The weight is rounded to 24 bits with its 10-bit exponent kept and
       is held unpacked per head (numerics, Normalized output).
     - ``top-accuracy_subnormal_v``, ``unit-writeback``, ``unit-model``

Raipur-ATTN design review
=========================

The architecture was reviewed before any RTL by reviewers who had only the
requirements and the plan. Each finding below was worked through as a
concrete case, the plan was fixed, and the fix is part of the
specification. A second review of the plan added the cases marked S. The
last column names the test or run that covers each case.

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

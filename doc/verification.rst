Raipur-ATTN verification plan
=============================

We check the engine against one bit-exact transaction-level reference model
(``dv/model``), written in C++ from the interface and numerics
specifications without reading the RTL. A class-based SystemVerilog
testbench under Verilator (``dv/tb``) drives two engine copies that share one
AXI memory model, and its scoreboard compares every output byte, status
entry and NaN flag with the model. A NumPy and ml-dtypes float64 attention
(``dv/model/f64_check.py``) checks the accuracy bound on the same vectors.

Every simulation is built with assertions on and random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``), runs
on fixed seeds, and fails on a mismatch, an assertion or the cycle watchdog.

Memory model
------------

- 200-cycle read latency, up to 64 bursts accepted per port;
- responses reordered across IDs and in order within an ID, beats of
  different IDs interleaved, random R gaps;
- random AR, AW and W ready, random B delay;
- SLVERR or DECERR injected on a chosen read or write burst;
- a reset per port that drops that port's outstanding transactions;
- assertions: burst size and length, no 256-byte crossing, all strobes set,
  no write outside the job's output, no byte written twice, every read burst
  expected and read once, and read order within each category.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - target
     - unit
     - checks
   * - ``unit-model``
     - reference model
     - arithmetic helpers against independent computations, float64 bound
       of the numerics on random jobs
   * - ``unit-arith``
     - FP primitives
     - random and corner vectors against the model
   * - ``unit-score``
     - score unit
     - every score against the model, masks, busy fraction
   * - ``unit-softmax``
     - online softmax
     - probabilities, shifts, fresh bits and head state against the model
   * - ``unit-value``
     - value accumulator
     - accumulator rows against the model, merge adds, hazard stall
   * - ``unit-writeback``
     - merge and write-back
     - written bytes of every output kind, AXI write rules
   * - ``unit-reader``
     - KV read engine
     - release order, staging contents, abort, outstanding depth
   * - ``unit-walker``
     - page walker
     - command lists of random jobs and corner ranges
   * - ``unit-frontend``
     - command front end
     - registers, queue, dispatch, interrupt, reset

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - target
     - content
   * - ``top-smoke``
     - one normalized job for every format, d and G in {1, 3, 8}
   * - ``top-corners``
     - one token, 17 tokens, windows and starts inside a page, empty range,
       shared physical page, odd G at d = 64, NaN, infinity and subnormal
       inputs, one score far above the others, partial jobs, review cases
       S2, S3 and S5
   * - ``top-random``
     - three seeds of random jobs with backpressure on every channel and
       several jobs queued, float64 bound over the dumps
   * - ``top-errors``
     - read errors on table, query and key bursts with the next job queued,
       write error, descriptor errors, full queue
   * - ``top-reset``
     - one copy reset in mid-traffic while the other runs, APB access in
       the first cycle after reset
   * - ``top-split_merge``
     - split on two copies, merges of 1 to 16 records on either copy,
       window masking every score
   * - ``top-online``
     - one job with its scores rising, falling and in random order
       (online rescaling against the float64 two-pass result), a merge of
       16 records with empty, fully masked and poisoned records
   * - ``top-perf_port``
     - port busy for FP8, d = 128, G = 1 to 4, 4,096 tokens
   * - ``top-perf_mult``
     - multiplier busy for FP8, d = 128, G = 8, 4,096 tokens (d = 64
       reported)

Invariants
----------

- Every page of a job is read exactly once and consumed in token order,
  however the responses return: the memory model checks the reads, and the
  bit-exact output checks the order of consumption.
- Online rescaling matches a two-pass softmax within the accuracy bound:
  the float64 check runs over ``top-online``, whose job has its scores
  rising, falling and in random order, and over every random job.
- A merged split equals the unsplit job within the bound: ``top-split_merge``.
- The reorder buffer loses and duplicates nothing: SymbiYosys proof
  (``make formal``) and the same properties as SVA in the bound checker.

Coverage
--------

``make coverage`` rebuilds the unit and top-level testbenches with line and
branch coverage, runs the same tests and seeds, and merges the results. It
fails below 90% of the lines or branches of the shipped RTL (checkers and
macro models excluded), or if a cover point of ``dv/coverage/rpa_cover.sv``
is not hit. The cover points are bound to the top's ports and follow the
tests above and the review table. Every exclusion is listed with its reason
in ``dv/coverage/exclusions.txt``.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one line each,
drawn once by ``dv/mutants/draw.py`` across the seven units, half of them in
control logic. ``make mutants`` applies each one to a copy of the tree and
runs the unit test named in its row. A mutant that builds and passes its
test is a survivor and fails the target, unless it is proved equivalent or
is one of at most two waivers in ``dv/mutants/waivers.tsv``.

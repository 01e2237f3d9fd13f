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
  expected and read once, read order within each category, and read order
  across jobs.

The order across jobs is the one of the interface specification, section
AXI reads. The model matches each accepted AR against the jobs of its port in
queue order:

- the oldest job that still owes reads may issue any of its next bursts;
- the job right behind it may issue its next block-table burst once the
  oldest has issued every block-table burst, and nothing else;
- no read of a job two or more places behind the oldest is accepted.

A job whose read error has been issued may drop the rest of its bursts, so it
stops holding back the jobs behind it. Once a later job has read past it, it
may not read again. Neighbouring pieces of a split sequence can share pages,
so a burst that such a job still lists may be the next burst of a later job.
The model gives it to the later job and reports the closed job only when no
later job expects the burst. A descriptor-error job reads nothing and is
passed over, so the job behind the oldest is the next job that reads at all.
Its table block closes only the table reads of the job that reads ahead of
it, also when that job has failed and still issues its pages.

RAM read data
-------------

The RAM models follow the registered read port of the register-file macros
strictly. Read data is valid in the cycle after a read and pseudo-random in
every other cycle, in both macro models and in the behavioural array. Each
RAM instance has its own generator, started from the simulator's random
initial value, so a run repeats for a given ``+verilator+seed+N`` and the
testbench's own random sequence does not depend on RAM activity. Synthesis
and ``make elab`` see the plain registered read, because the noise sits
outside ``SYNTHESIS``.

The bound RAM checker fails if the read data after an idle cycle equals the
last read word ``ceil(64 / Width)`` times in a row (4 times for the narrowest
RAM, 17 bits), so a model that holds its data fails every test that leaves a
RAM idle after a read. Every testbench builds on either RAM view:
``RAM_VIEW=macros`` uses the macro tiles and the register-file models, and
the default is the behavioural array. ``make unit-test`` and ``make
top-test`` pass on both views.

The stricter models found one unit that relied on held data. The front end
offered read jobs straight from the descriptor store output and read the
store only once, and it now reads the store again in every cycle of an
offer. ``unit-frontend`` fails on seed 1 without that fix.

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
     - written bytes of every output kind, AXI write rules, partial data
       beats beyond the record count of a merge dropped
   * - ``unit-reader``
     - KV read engine
     - release order, staging contents, abort, outstanding depth
   * - ``unit-walker``
     - page walker
     - command lists of random jobs and corner ranges
   * - ``unit-frontend``
     - command front end
     - registers, queue, dispatch, interrupt, reset
   * - ``unit-tb_mem``
     - memory model read order
     - legal and illegal burst sequences across jobs: a block table one job
       ahead, before the oldest job's last block table, two jobs ahead and
       behind a descriptor error, a later job's query, a shared block table,
       a failed job that reads after a later job, and a failed job that reads
       its pages after the table block of the job behind a descriptor error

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
   * - ``top-error_points``
     - SLVERR and DECERR on the first, a middle and the last burst of every
       read kind (table, query, key, value, partial header and body), on one
       beat of it, each failed job followed by a clean job of its shape; the
       next job's table read-ahead failed while a long job runs, also behind
       a descriptor error; a running job failed after the next job's table
       read-ahead; page sizes changing after a failure; a merge behind a
       failed partial job; NaN flags of failed jobs; write errors on the
       first and last response of every output kind under slow write
       responses; interrupt bits, enables, completion timing and a set
       against back-to-back clears; counters; two queues of 14 jobs with
       failures back to back on busy ports. ``+ERROR_SWEEP`` puts both
       responses on every beat position of every chosen burst
   * - ``top-error_soak``
     - two seeds of 40 random jobs per copy on busy ports, a third of them
       failed by a read fault at a random burst and beat, some by a write
       fault or a bad descriptor; ``+SOAK_JOBS=N`` sets the length
   * - ``top-reset``
     - one copy reset in mid-traffic while the other runs, APB access in
       the first cycle after reset
   * - ``top-error_reset_read``
     - SLVERR or DECERR on a key or value burst in the middle of a 400-token
       job with a job queued behind it. R is held for every other ID once the
       failed burst is taken, so its beats arrive while earlier bursts are
       open and later ones are outstanding, and the copy is reset before the
       job can complete. The other copy reads throughout and must end as if
       no reset had happened
   * - ``top-error_reset_write``
     - a SLVERR write response on the first or the last burst of a job,
       handed over in the cycle before the first reset edge, at that edge or
       held for the edge after it (the memory model confirms each placement);
       every valid, ready, ``pready`` and ``irq`` low in every reset cycle
   * - ``top-error_reset_irq``
     - reset while ``IRQ_STATUS`` bit 1 is set by a read or a write error and
       ``irq`` is high, with a long job still reading; ``IRQ_ENABLE`` written
       to 3 in the first cycle after reset; the other copy keeps its raised
       interrupt and its running job through the reset
   * - ``top-error_reset_descriptor``
     - a completed descriptor-error job not yet retired, then a reset with no
       next job, with the next job rung just before, or with it already
       reading, on each copy; no access for 400 cycles after reset, and the
       next job takes entry 0
   * - ``top-bus_edges``
     - R beats interleaved across IDs with gaps, R held 4,000 cycles with
       32 bursts outstanding, ARREADY low 8,000 cycles, AWREADY, WREADY and
       B each held back alone, read errors on one beat of a burst with R
       held; every register read, every read-only register written, 19
       unmapped addresses and partial strobes on every writable register
       during a run, back-to-back APB chains, DOORBELL and RETIRE on a full
       queue; a one-cycle reset with 32 reads held and a W burst cut half
       way, a reset inside a W burst while the other copy runs, APB chains
       from the first cycle after reset, then jobs of every kind
   * - ``top-rules``
     - the exact port rules of the interface specification: one wait state
       on every APB access (a chain of 24 back-to-back accesses over every
       register class), ``rready`` and ``bready`` from the first cycle after
       reset, outputs low in every reset cycle, resets in the cycles of an
       access and of a DOORBELL and PSEL held across the release, counter
       clears meeting R beats, the ``CNT_CYCLES`` window for one job, a
       descriptor error and two overlapping jobs, and a completion met in
       its own cycle by ``JOB_STATUS`` and ``IRQ_STATUS`` reads, a W1C
       clear and ``IRQ_ENABLE`` writes (timed against a dry run of the
       same job); the memory model checks every W beat against the rise of
       its burst's AWVALID
   * - ``top-rules_aw_after_w``, ``top-rules_aw_after_wlast``
     - normalized, partial and merge jobs, quiet and on a busy port, with a
       slave that holds ``awready`` low until it sees the burst's
       ``wvalid``, or until it takes its ``wlast``
   * - ``top-rules_reset_outputs``
     - ``awvalid`` and ``wvalid`` held high into a reset by ``awready`` and
       ``wready`` held low, every output low from the first reset cycle
   * - ``top-modes``
     - two seeds of job streams on both copies that change G, format, d,
       scales and job kind from job to job, with lengths from 1 to 4,096,
       empty ranges, windows on the last token, ends on and one past a page
       boundary, pages shared across jobs and copies and repeated within a
       job; the queue kept at 15 or 16 with refused doorbells, status,
       ``QUEUE``, ``REFUSED``, counters and ``IRQ_STATUS`` read during the
       run; partials merged on the other copy as soon as they are done.
       ``+MODES_JOBS`` and ``+MODES_ROUNDS`` set the length
   * - ``top-modes_pairs``
     - every ordered pair of the 12 modes (job kind, format and d) back to
       back on both copies, with the queue full and descriptor errors in
       between
   * - ``top-numerics_extremes``
     - NaN and infinity in masked rows of read pages, scores at both
       saturation limits, infinite and NaN keys that poison or mask a
       score, fully masked pages, the saturated running maximum,
       scales of zero, subnormal, infinite and NaN, all-zero and subnormal
       queries, E4M3 NaN codes, single-token jobs checked against one
       rounding alone, merges of 16 records with empty, poisoned and widely
       spread maxima, splits at tokens that are not a multiple of 16 with
       their own scatter per piece, and a random sweep (``+SWEEP=N``)
   * - ``top-accuracy_recipe``
     - one normalized 12-token BF16 job built from a linear congruential
       recipe (seed 9019, elements multiples of 1/64, K_SCALE 12), whose
       element 22 cancels to a ratio of 5.5e4
   * - ``top-accuracy_gaussian``
     - normalized BF16 jobs at d = 64, G = 1, 16 to 215 tokens, integer
       K_SCALE from 4 to 16, query, keys and values from N(0, 1): jobs 0
       to 199 of the generator and 21 listed jobs that hold elements beyond
       2 ulp when scores are rounded to FP32
   * - ``top-accuracy_channel``
     - 400 normalized BF16 jobs whose key element 0 is 32 and query element
       0 is 1, so that every score sits near 64 with a spread of a few
       units, as a key cache with one outlier channel gives
   * - ``top-accuracy_subnormal_k``
     - a two-token job at ``K_SCALE`` = 2^-149 whose exact output is
       1 / (1 + e^8), then 16 normalized BF16 jobs at d = 64 and 128, G = 1
       and 2, with ``K_SCALE`` from 2^-149 to 255 * 2^-149 and queries and
       keys scaled so that the base-2 scores spread by a few units
   * - ``top-accuracy_tiny_scores``
     - a two-token job with scores of +2^-136 and -2^-136 and opposite
       values, whose exact output is zero, then 8 BF16 and FP8 jobs with
       subnormal queries of either sign, in which every even value element
       of an odd token negates the token before it
   * - ``top-accuracy_subnormal_v``
     - a two-token job at ``V_SCALE`` = 2^-149 with values of 2^120, whose
       exact output is 2^-29, then 12 BF16 jobs with ``V_SCALE`` from
       2^-149 to 255 * 2^-149 and values near 2^100 to 2^110
   * - ``top-split_merge``
     - split on two copies, merges of 1 to 16 records on either copy,
       window masking every score
   * - ``top-online``
     - one job with its scores rising, falling and in random order
       (online rescaling against the float64 two-pass result), a merge of
       16 records with empty, fully masked and poisoned records
   * - ``top-perf_port``
     - port busy for FP8, d = 128, G = 1 to 4, 4,096 tokens, then a stream
       of 64 back-to-back 64-token jobs at G = 4 with the queue kept full
   * - ``top-perf_mult``
     - multiplier busy for FP8, d = 128, G = 8, 4,096 tokens, then FP8 at
       d = 64 and BF16 at d = 128
   * - ``top-stale_staging``
     - the first job after power-up on each copy over tokens [0, 17), so
       most of a staging slot keeps its random power-up contents, then
       pairs in every format and d where a job with NaN in every value (and
       key) row is followed by one whose masked rows, at the start or end of
       a page, hold NaN and infinity; the last pair on a busy port
   * - ``top-underflow``
     - one score about 400 above the rest, and NaN or infinite values in
       attended tokens whose probability underflows, in the page of the high
       score and in later pages; outputs and NaN flag checked against the
       model and against the underflow rule alone
   * - ``top-queue_order``
     - two descriptor errors and a good job queued behind a 4,096-token
       job; the errors must stay queued until the long job is done, and
       ``irq`` must not rise before its last write response
   * - ``top-gate``
     - the job sequence of ``make gate`` on copy 0 alone: FP8 at d = 128
       and G = 8, BF16 at d = 64 and G = 5 with its range ending and its
       window starting inside a page, two partial jobs and their merge
       queued together, and a job failed by SLVERR on a key burst with a
       clean job queued behind it

In the four ``top-error_reset`` tests every register reads its reset value
after the reset, starting with an access in the first cycle, and the next
jobs of the copy complete clean and match the model, with ``CNT_RBEATS`` and
``CNT_SCORE`` exact.

Performance figures
-------------------

The perf tests time each measurement themselves. Only the last job of a
measurement enables its interrupt, and the elapsed time runs from the first
doorbell to the cycle in which ``irq`` is first seen high. The memory model
counts the R beats, and the row products come from the job geometry with the
table of the interface specification, section Registers. ``CNT_RBEATS`` and
``CNT_SCORE`` must equal these counts, and ``CNT_CYCLES`` must lie between 1
and the elapsed time. Any difference fails the test, reported figures
included.

The busy figures divide the testbench counts by the elapsed time. That time
also holds the doorbell, the start and the write-back tail, so a figure is
never above the same figure taken from the counters. Both are printed on the
``PERF`` lines.

.. list-table::
   :header-rows: 1

   * - figure
     - test
     - status
   * - port busy, FP8, d = 128, G = 1 to 4, 4,096 tokens
     - ``top-perf_port``
     - target, at least 0.85
   * - port busy, 64 back-to-back 64-token jobs, FP8, d = 128, G = 4
     - ``top-perf_port``
     - reported
   * - multiplier busy, FP8, d = 128, G = 8, 4,096 tokens
     - ``top-perf_mult``
     - target, at least 0.90
   * - multiplier busy, FP8, d = 64, G = 8, 4,096 tokens
     - ``top-perf_mult``
     - reported
   * - multiplier busy, BF16, d = 128, G = 8, 4,096 tokens
     - ``top-perf_mult``
     - reported
   * - busy figures from ``CNT_CYCLES``
     - both
     - reported
   * - output elements within 2 and 4 BF16 ulp of float64
     - tests marked ``f64``
     - target, the bound of the numerics specification
   * - line and branch coverage of the shipped RTL
     - ``make coverage``
     - target, see Coverage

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

Proofs
------

``make formal`` runs six SymbiYosys proofs. Each harness reads the RTL
through ``read_slang`` and states its properties as immediate assertions on
explicit state, and the same rules run as concurrent SVA in the bound
checkers in every simulation. Every environment applies reset in the first
cycle. The reorder-buffer and staging-ring proofs keep it high from then on.
The proofs of the bus masters and of the front end let reset fall again in
any later cycle, and a slave model forgets its outstanding bursts with it.
Each proof has a cover task (smtbmc, yices) that must reach the states named
after the table, so that no property holds vacuously. Every proof below is
unbounded.

.. list-table::
   :header-rows: 1

   * - target
     - design and size
     - environment
     - proved
   * - ``formal-rob``
     - reorder buffer, 4 slots, 2 IDs, 2-beat bursts (abc pdr)
     - a legal slave that answers accepted bursts in order within an ID and
       interleaves IDs, any ``rresp``, free head ready
     - only the oldest slot leaves and never stalls once it may, released
       beats carry their own burst and beat, one failure notice per failed
       job
   * - ``formal-stage``
     - staging ring at full size (abc pdr, and smtbmc bitwuzla by
       induction)
     - free page items and consumer reads within their handshakes
     - slot ownership, and the placement of every write in linear and
       skewed order
   * - ``formal-ar``
     - issue stage with a 4-slot, 2-ID reorder buffer, 8-beat bursts and
       40-bit addresses (abc pdr; the address and outstanding bounds by
       k-induction at depth 8); the whole reader at full size for the
       reset rules (induction at depth 1)
     - free ``arready`` and consumer ready, read commands free within their
       handshake with the first row of a page at or before its last, a
       legal slave with interleaved IDs and any ``rresp`` on any beat
     - ``arvalid`` held until ``arready`` with every AR field stable, INCR,
       ``arsize`` 5, ``arcache`` and ``arprot`` fixed, ``arlen`` 0 to 7 as
       the command gives it, no 256-byte crossing, the address, length and
       ID that the command and its slot give, no more bursts outstanding
       than slots, no more on an ID than its slots, no AR for a slot that
       is not free, ``rready`` equal to ``rst_n``, ``arvalid`` low in reset
   * - ``formal-wb``
     - write master ``rpa_wb_axi`` at its shipped widths (smtbmc bitwuzla,
       k-induction at depth 6)
     - free ``awready``, ``wready`` and ``bvalid``, any ``bresp``, B only for
       a burst whose AW and last W beat were taken, a job start with a
       32-byte aligned base held until completion, any beat count, a beat
       store that returns the same data for two reads of a complete beat
       (followed at one freely chosen bit)
     - AW and W payloads stable until their handshakes, fixed AW fields and
       strobes, no 256-byte crossing, ``wlast`` on exactly the last beat of
       every burst, no W beat before the cycle after its burst's AW request
       and never more beats than the requested bursts hold, at most 4 bursts
       outstanding, ``bready`` equal to ``rst_n``, ``awvalid`` and
       ``wvalid`` low in reset, W data from the oldest beat, bursts from the
       base in address order adding up to the beat count, completion only
       after the last response, and the write error flag set exactly when a
       response was SLVERR or DECERR
   * - ``formal-apb``
     - the whole front end (smtbmc yices, k-induction at depth 8)
     - an APB4 master that holds each access until ``pready``, back-to-back
       accesses, any address, strobe and data, a free read side, completions
       only of the active job after the read side took it, free counter
       events
     - exactly one wait state, ``pslverr`` in exactly the listed cases, read
       data of every register, reset values after any reset, no register
       change without an accepted write or its own event, set before clear
       in ``IRQ_STATUS``, ``CNT_CLEAR`` before the events of its cycle, and
       the descriptor and descriptor-check result pushed at a doorbell equal
       to the decode of the staging writes
   * - ``formal-queue``
     - the whole front end with its descriptor stores cut to the bits that
       the properties read (abc pdr for the ring, smtbmc bitwuzla by
       k-induction at depth 1 for the order tasks, and abc bmc3 to depth 20
       on the properties alone)
     - as ``formal-apb``, and one doorbell marked by a colour bit (of
       ``WIN_BEGIN`` and ``K_SCALE``) that no other doorbell carries
     - ``QUEUE`` count, head and tail equal to doorbells less retires, a
       doorbell refused exactly at 16 occupied entries, no error code or NaN
       flag on a free entry and no NaN flag on a queued one, the marked
       descriptor dispatched at its turn with its tag on the read side and
       on the compute link and by no other dispatch, no dispatch without a
       waiting job, and a merge taken only when every job ahead of it is done

The cover tasks reach, for the bus masters, every reorder-buffer slot
outstanding, an AR held under a low ``arready``, interleaved R beats of two
IDs, 4 write bursts outstanding, a W beat ahead of its AW handshake, an
8-beat burst, SLVERR and DECERR responses, and a reset with bursts
outstanding followed by a new burst. For the front end they reach
back-to-back accesses, a refused doorbell and a dispatch with 16 entries
occupied, a retire, an interrupt set meeting its clear, a counter clear in a
busy cycle, a merge taken behind other entries, and a reset in mid-access
and across an access.

The induction proofs (``formal-ar``, ``formal-wb``, ``formal-apb`` and
``formal-queue``) also assert invariants that tie the harness's counters to
registers of the design, and these invariants are proved with the
properties. A change of those internals that keeps every rule can therefore
fail a proof until its invariants are updated. The ``formal-ar`` proof is
exact to the cycle against its model of the issue stage
(``rpa_kv_reader_issue_model``, the same module that the issue checker runs
in simulation), so it fails on a harmless change of issue timing as well. A k-induction proof at a small
depth shows a fault beyond its base case only as a failed induction step,
with no trace. The write master proof therefore runs its induction at depth
6, and the queue proof keeps its bounded check, so that a fault in the
first cycles after reset gives a counterexample. For a deeper trace of the
write master, its task ``bmc`` (``sby -f wb.sby bmc`` in ``dv/formal/wb``,
abc bmc3 to depth 20, about 4 minutes) runs outside ``make formal``.

Coverage
--------

``make coverage`` rebuilds the unit and top-level testbenches with line and
branch coverage, runs the same tests and seeds, and merges the results. It
fails below 90% of the lines or branches of the shipped RTL, or if a cover
point of ``dv/coverage/rpa_cover.sv`` is not hit. The shipped RTL is the
list of ``rtl/rpa.f``, so the checkers, their models and the macro models
are left out. The cover points are bound to the top's ports and follow the
tests above and the review table. Every exclusion is listed with its reason
in ``dv/coverage/exclusions.txt``.

Some cover points need to know which job a read belongs to. The monitor
computes, at each doorbell, the block-table, query, page and record bytes
that the job must read, and gives each AR to the oldest job that still has
bytes of that kind to request inside the matching window. A burst outside
every window is a page read of the oldest job with page bytes left. A job
whose read returns an error is dropped from this accounting. Facts that
depend on memory contents (scores, values of masked rows) are read from the
testbench memory through DPI when the job is rung, and sampled when the job
completes without error.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``table_read_ahead_of_pages``
     - a page read of a job is issued after a block-table read of a later
       job
   * - ``masked_nan_value_in_page``
     - a job completes whose attended pages hold a masked row with a NaN
       value
   * - ``underflowed_token_special_value``
     - a job completes in which an attended token with a finite score more
       than 255 below its page's running maximum has a NaN or infinite
       value
   * - ``descriptor_error_behind_running_job``
     - a descriptor error completes after a read of an earlier job was
       issued while it was queued
   * - ``short_jobs_overlap_on_reads``
     - a read of a job of 1 to 64 attended tokens is issued while a read of
       an earlier such job is in flight

``table_read_ahead_of_pages`` is only reached by a walker that reads the
next job's block table before the last pages of the current job. A walker
that takes one job at a time never hits it, and ``make coverage`` then
reports it unhit.

Gate-level checks
-----------------

``make gate`` simulates the netlist that ``make synth`` writes, or the one
that ``GATE_NETLIST`` names, with the macro models of ``rtl/macros``. It runs
outside the test command because its Verilator build takes about 20 minutes.
A missing netlist or cell view, a build error, a time-out or a mismatch
fails the target.

- Job sequence. The top-level testbench is built with its ``NumEngines``
  parameter set to 1, so copy 0 is the netlist and copy 1 has no engine.
  It runs the test ``gate`` with random backpressure and reordering on the
  read port (see the table below), and the scoreboard checks every output
  byte, the status and the NaN flag of each job against the reference
  model. The same test runs on the RTL as ``top-gate`` with the same seed.
  Verilator reads every standard cell as its Liberty function, written by
  ``dv/gate/inline_cells.py``, because inlining 450,000 cell modules takes
  Verilator longer than the whole run.
- Reset from an unknown state. Icarus Verilog runs the netlist with the
  platform's Verilog cell views and nothing initialized. ``rst_n`` is held
  low for five edges with every input known.

.. list-table::
   :header-rows: 1

   * - phase
     - check
   * - in reset, from the second cycle
     - every control output known, and ``s_apb_pready``,
       ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``,
       ``m_axi_wvalid``, ``m_axi_bready`` and ``irq`` low
   * - first cycle after reset
     - an ``ID`` read starts and returns 0x5250_4131 without ``PSLVERR``
   * - after reset
     - ``IRQ_STATUS``, ``IRQ_ENABLE``, ``REFUSED``, the counters and every
       ``JOB_STATUS`` read zero, and ``QUEUE`` shows no occupied entry and
       is not full
   * - every cycle after reset
     - control outputs known, no read, write or interrupt, and
       ``m_axi_rready`` high

The jobs of ``gate`` run in this order, each one drained before the next
step starts:

.. list-table::
   :header-rows: 1

   * - step
     - jobs
   * - ``fp8``
     - normalized FP8, d = 128, G = 8, tokens 5 to 44
   * - ``bf16``
     - normalized BF16, d = 64, G = 5, tokens 3 to 70, window from 21
   * - ``split_merge``
     - partial BF16 jobs over tokens 7 to 49 and 50 to 89 (d = 128, G = 3),
       then the merge of their two records, all queued at once
   * - ``read_error``
     - FP8 job (d = 128, G = 2, 80 tokens) with SLVERR on a key burst near
       the middle of its reads, and a BF16 job queued behind it that must
       complete without error

The test prints the cycles of each step, and ``make gate`` prints them with
the build and run times and peak memory of both simulations. Both
simulations are zero-delay with no SDF.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 38 deliberate test bugs, one line each,
drawn by ``dv/mutants/draw.py`` across the seven units, half of them in
control logic. Draws 1 to 4 and 9 hold 30 rows over every unit, after the
rows whose line is gone were pruned, and later draws only add rows. Draws
5 to 8 took two rows each from the file that one of the bus or front-end
proofs covers (``rpa_wb_axi``, ``rpa_kv_reader_issue``,
``rpa_cmd_frontend_regs`` and ``rpa_cmd_frontend``), and their rows name
that proof's target. Draw 9 took two rows from the score scale path and
the softmax exponential (``rpa_score_scale`` and ``rpa_softmax_exp``). ``make mutants`` applies each one to a copy of the
tree and runs the test named in its row. A mutant that builds and passes
its test is a survivor and fails the target, unless it is proved
equivalent or is one of at most two waivers in ``dv/mutants/waivers.tsv``.
A proof kills a mutant only with a counterexample of a prove task. A proof
that no longer closes by induction, a failed cover task and a proof that
cannot run are no kill.

Raipur-ATTN microarchitecture
=============================

The engine is seven units in one clock domain. The read side (page walker
and KV read engine) runs ahead of the compute side and may hold data of
several jobs at once. The compute side (score unit, online softmax, value
accumulator, merge and write-back) works on one job at a time, the one that
the command front end presents on the compute job link.

::

             APB                                         irq
              |                                           ^
    +---------v-----------+  read job  +-------------+    |
    | rpa_cmd_frontend    |----------->| page walker |    |
    | regs, queue, status |            +--+-------^--+    |
    +---------+-----------+     read cmds |       | table |
              | compute job               v       |       |
              |            +---------------------------+  |
              |            | rpa_kv_reader             |<==== AXI4 read
              |            | AR issue, 32-slot ROB,    |  |
              |            | K and V staging rings     |  |
              |            +--+---------+---------+----+  |
              |        query, | K pages | V pages | partials
              v          K    v         |         v       |
    +-----------------+ scores +------------+  +-----------------+
    | rpa_score_unit  |------->| rpa_softmax|  | rpa_merge_wb    |==> AXI4 write
    +-----------------+        +--+------+--+  +--^-----------^--+
                          P tiles |      | head state  |      | acc read,
                                  v      +-------------+      | merge adds
                         +-----------------------------+      |
                         | rpa_value_acc               |------+
                         +-----------------------------+

Links
-----

Every link is a SystemVerilog interface with modports. A stream transfers
when valid and ready are both high. A raised valid holds, with its payload
unchanged, until it is taken.

.. list-table::
   :header-rows: 1

   * - link
     - interface
     - from, to
     - carries
   * - read job
     - ``rpa_job_if``
     - front end, walker
     - next job for the read side, with its queue index as tag
   * - compute job
     - ``rpa_cjob_if``
     - front end, compute units
     - current compute job (level), and its completion pulse from write-back
   * - read commands
     - ``rpa_rdcmd_if``
     - walker, reader
     - table, query, page, partial and end commands; failure notice back
   * - table, query, partial beats
     - ``rpa_beat_if``
     - reader, walker, score unit, write-back
     - 256-bit beats in issue order, then one END or ABORT marker per job
   * - K pages, V pages
     - ``rpa_page_if``
     - reader, score unit, value accumulator
     - one item per staged page, then one END or ABORT marker per job
   * - K stage, V stage
     - ``rpa_stage_if``
     - reader, score unit, value accumulator
     - read port of the staging ring, data one cycle after the enable
   * - scores
     - ``rpa_score_if``
     - score unit, softmax
     - one or two scores a transfer, then one marker per job
   * - P tiles
     - ``rpa_ptile_if``
     - softmax, value accumulator
     - tile writes into the accumulator's double buffer, and a page item
       with per-head shift and fresh bits; then one marker per job
   * - head state
     - ``rpa_head_if``
     - softmax, write-back
     - final m, l, empty and poison bits of the job's heads
   * - accumulators
     - ``rpa_acc_if``
     - value accumulator, write-back
     - row reads, merge adds, busy, and the end-of-job event

Job tags and markers
--------------------

Every item on every link carries the job's queue index as its tag. A compute
unit takes an item only while ``compute_job.active`` is high and the item's
tag equals ``compute_job.tag``, so data of a job that the read side fetched
early waits in its stream until the compute side reaches that job.

The read side ends every job, including an empty one and a merge, with one
marker on each of its five release streams (table, query, partial, K pages,
V pages). The marker is END, or ABORT if a read of the job failed. Each
compute unit forwards the marker of its input once every earlier item of the
job has left it, and then clears its per-job state. A unit with two inputs
waits for the marker on both. A unit that sees ABORT on one input discards
that job's items on its other inputs until their markers arrive. Markers are
taken independently on each stream, so no unit waits for one marker before
taking another.

Front end
---------

Descriptor checks run at the doorbell. The front end keeps two dispatch
pointers into the queue. The read pointer offers jobs to the walker in queue
order, skipping descriptor-error jobs, and holds a merge job until every
earlier job is done. The compute pointer presents the oldest job that is not
done on the compute job link: a descriptor-error job is marked done at once,
and any other job is held active until write-back pulses ``done``. The link
then drops ``active`` for at least one cycle.

Page walker
-----------

The walker takes one read job at a time and turns it into read commands in
the order that the reader issues them:

- attention: the table blocks ahead of use, then one ``RD_QUERY`` of
  ``2 G d / 32`` beats, then one ``RD_PAGE`` per attended page with its K and
  V page addresses and its first and last attended row, then ``RD_END``;
- merge: one ``RD_PARTIAL`` of 2 beats per record (header), then one
  ``RD_PARTIAL`` of ``4 G d / 32`` beats per record (body), then ``RD_END``.

A table block is requested with ``RD_TABLE`` only when the walker's entry
buffer has room for all 8 beats, so table data never blocks the head of the
reorder buffer. The first ``RD_TABLE`` of a job goes before its
``RD_QUERY``. When the reader reports a failure of the walker's current job,
the walker stops and sends ``RD_END`` at once. Table beats of other jobs,
and markers, are discarded.

KV read engine
--------------

The reader splits commands into bursts of at most 8 beats that end at
256-byte boundaries. A page command gives the K bursts that hold rows
``first`` to ``last``, then the V bursts likewise. ``RD_END`` takes a slot
of its own that issues no burst.

Reorder buffer. A command is issued only when a slot is free, and the slot
is reserved at issue. Slots are used in ring order and slot i always uses
ARID ``i mod 8``, so the outstanding slots of one ID are in ring order and a
beat with RID r belongs to the oldest outstanding slot of ID r. The head
releases its beats in order, one a cycle, to the stream named in the slot,
and frees the slot after its last beat has arrived and been released. An END
slot is released as one marker on all five streams, each taken separately.

Staging. A K page goes into the K ring, whose slot size is the job's page
size (2, 4 or 8 slots). A page's rows sit at their row offsets inside the
slot, and rows that were not read keep stale data. The page item becomes
valid when all K beats of the page are in the ring, and its handshake frees
the slot. V likewise. A page of another size waits at the head of the
reorder buffer until its ring is empty. The staging address of row r, beat b
of slot s is ``s * 16 * rb + r * rb + b``, with rb the row beats (2, 4 or 8).

Errors. A beat with SLVERR or DECERR marks its slot failed and its job
failed, and the reader reports the job to the walker. The issue stage drops
the job's later commands up to its ``RD_END``. When a failed slot reaches
the head, that slot and every later slot of the job are dropped once all
their beats have arrived, and the job's END slot is released as ABORT. The
ABORT therefore leaves only after the last beat of the job has arrived.

Compute side
------------

The score unit loads the query from its query stream (``2 G d / 32`` beats),
then takes K pages. For each page it reads the 16 token rows in order and
produces the scores of every head, one head a cycle at d = 128 and two heads
of one token at d = 64, with minus infinity for rows outside
``[first, last]``. It retires a K page item after its last staging read.

The softmax buffers a page of scores, forms the page maximum and the new
running maximum per head, writes the page's probabilities into a free P tile
buffer of the value accumulator, updates the running sum, and hands the tile
over with its per-head shift and fresh bits.

The value accumulator pairs each P tile with the next V page item, reads the
V strips, and updates the accumulator rows. Row ``h * d / 8 + e`` holds
elements ``8 e`` to ``8 e + 7`` of head h. It retires the V page item after
its last strip read and the tile after its last use. At the job's markers it
waits until every update has been written and raises the end event.

Write-back waits for the head state, the accumulator end event and the
partial stream marker of the job. For a merge it first reads the record
headers, then sends each contributing body row through the merge add path.
It then reads the accumulator rows in output order and writes the output.
After the last write response, or at once after an ABORT, it pulses
``done`` with the error code and the NaN flag.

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
done on the compute job link. Its fields are read from the descriptor store
into a register and ``active`` rises in the next cycle, so the compute units
see flip-flop outputs that hold while the job is active and no macro output
reaches the staging read addresses in one cycle. A descriptor-error job is
marked done as soon as the pointer reaches it, and any other job is held
active until write-back pulses ``done``. The link then drops ``active`` for
at least one cycle.

Page walker
-----------

The walker walks one job at a time and turns it into read commands in the
order that the reader issues them:

- attention: one ``RD_QUERY`` of ``2 G d / 32`` beats, one ``RD_PAGE`` per
  attended page with its K and V page addresses and its first and last
  attended row, then ``RD_END``;
- merge: one ``RD_PARTIAL`` of 2 beats per record (header), then one
  ``RD_PARTIAL`` of ``4 G d / 32`` beats per record (body), then ``RD_END``.

Block-table reads run ahead of the walk, by one job at most. A fetcher
requests the table blocks of the walking job and, once its last block is
requested, those of the job on offer from the front end. The walker reads
the offered fields before it takes the job, because an offer holds them
until it is taken. The next job's ``RD_TABLE`` commands can therefore come
before the current job's ``RD_END``, while every other command of a job
follows the ``RD_END`` of the job before it. The first ``RD_TABLE`` of a job
always comes before its ``RD_QUERY``. The next job is taken once its
predecessor's ``RD_END`` is issued, and its ``RD_QUERY`` and pages follow
without a table round trip.

The entry buffer holds four table blocks, at most two of them for one job.
A block is requested only when a slot is free and its job holds fewer than
two, so table beats are always accepted and never hold the head of the
reorder buffer. A block is freed when its last entry is used, when its job's
``RD_END`` is issued, or when the reader reports a failure of its job. Beats
are matched to blocks by job tag and block order, and beats that match no
block belong to a failed or ended job and are dropped.

When the reader reports a failure of the walking job, the walker stops that
job's table reads and sends ``RD_END`` at once. A failure of the next job
stops its table reads, and that job sends only ``RD_END`` when it is taken.
Neither failure disturbs the other job.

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
reorder buffer until its ring is empty.

Each ring is sixteen 64 x 64 register-file macros, and a read returns one
row of all sixteen. Slot s takes rows s * 64 / S to (s + 1) * 64 / S - 1 of
a ring of S slots. K is stored as in memory: page byte o is in row o / 128
of the slot, macro (o / 8) mod 16. In V, chunk c (bytes 8c to 8c + 7) of
token t is in macro (t + c) mod 16 at row c of the slot, so one read returns
chunk c of all 16 tokens. A beat is written in the cycle after its release,
and rows outside the staged bursts keep stale data. The page item becomes
valid one cycle after the last beat is written, and its handshake frees the
slot, so a consumer must issue its last read of the slot by the cycle after
the handshake.

Errors. A beat with SLVERR or DECERR marks its slot failed and its job
failed, and the reader reports the job to the walker. The issue stage drops
the job's later commands up to its ``RD_END``. When a failed slot reaches
the head, that slot and every later slot of the job are dropped once all
their beats have arrived, and the job's END slot is released as ABORT. The
ABORT therefore leaves only after the last beat of the job has arrived.

Compute side
------------

The score unit and the value accumulator take their lane count as a
parameter (``Lanes``), which is 128 in the shipped top. A smaller count
(32 or 64, and 96 in the value accumulator) builds the same array with a
key row, a value strip and a head dimension scaled by the same factor, and
is used only to lay the units out at a reduced size.

The score unit keeps the current and the next job's query in a query store
of two job slots, found by tag, so the next job's query can arrive while
the current job computes. A slot is freed when its job's score marker is
sent. For each K page it runs one pass per head (a head pair at FP8 with
d = 64) over the page's attended rows, one staging read a row (two at BF16
with d = 128), so scores leave in page, head, token order. The head's query
row sits in a 2,048-bit register while the rows stream past, and the next
head's row is loaded into a second register in four reads (two at BF16 with
d = 64) and copied over when the head's first row reaches the multiply
stage, so a head change is free from 5 attended rows at FP8 and from 3 at
BF16. The query register holds BF16 elements in lane order: at FP8 lane l
takes element l, and at BF16 lane pair p takes elements p and 64 + p. A row
then passes four stages from its staging read to its exact sum, and five
more to its score:

- Stage 1 forms the exponent sum of every lane from the key row and the
  query exponent fields, and registers the maximum of each group of four lanes
  beside the raw key row. The search reads only the exponent field and a
  zero-fraction flag of each query element, from the next head's register
  until the copy.
- Stage 2 finishes the maximum (Emax) and registers it once per 16-lane
  block beside a second copy of the key row. A BF16 row at d = 128 is two
  reads, and in each read only one lane of a pair carries an element. The
  second read puts the group maxima of the first into its free lanes, so its
  search gives the maximum of both reads. The first read waits here one
  cycle longer to use it.
- Stage 3 is the lanes. They decode key and query, multiply, align each
  product to Emax and compress each half of the array to fourteen carry-save
  rows, which are registered with the count of negative lanes.
- At FP8 with d = 64 each half of the array serves one head of the pair.
  Each half then has its own Emax, and the halves are summed and scaled
  apart.
- Stage 4 adds the correction row, joins the halves (and the two reads of
  a long row) and forms the exact sum, 39 bits in two's complement.
- Each half then has its own scale path. S1 forms the product of the sum
  and the 32-bit job constant C_sig as 33 carry-save rows, with the right
  shift that Emax and the K_SCALE exponent give. S2 and S3 add the low and
  the high half of the 71-bit product. S4 shifts it arithmetically onto a
  grid of 2^-25, one bit finer than the score, and flags a result out of
  range. S5 adds that half bit to round to nearest with ties up, saturates
  the result and applies NaN and the infinities.

C_sig itself is formed in the scale path of half 0 before the job's first
row issues, as the product of the K_SCALE significand and c_d shifted by
24 and rounded like a score, so the unit has no separate constant
multiplier. The K_SCALE decode normalizes a subnormal significand and
lowers the exponent in the right shift to match, so C_sig has 31 or 32
significant bits for every finite non-zero K_SCALE.

The K page item is taken from registered copies one cycle after it
appears, which costs one cycle a page (129 cycles a page at FP8, d = 128,
G = 8). The unit retires the K page item with the read of the last row of
the last pass.

The softmax works by head pair. Scores enter through a two-entry skid buffer
(``rpa_skid``) whose ready is a flip-flop, so no input port reaches
``score_ready``. The ready is set when the buffer will have room in the next
cycle, and the buffer's close input holds it low while no job is active and
from the job's marker until active falls. Its score page buffer is one
128 x 64 macro, double-buffered by page, whose word holds heads 2p and
2p + 1 of one token. A pair transfer at FP8 with d = 64 writes the whole
word and a single score writes its half under the write mask, so the macro
takes one write a cycle at every rate. The intake keeps the largest finite
score of the two heads and hands the pair to a reader through one register.
The reader updates m, the empty bit and the poison bit at the start of the
pair, then reads the 16 tokens in 16 cycles and feeds both exponential
pipelines. Tokens outside ``row_first`` to ``row_last`` and scores of minus
infinity, NaN or plus infinity give a zero probability with the attended bit
clear. Every P tile entry of the page's heads is written, two a cycle (heads
2p and 2p + 1 of one token). The page sum is formed exactly but serially:
the exponent of the page's largest probability is known at the start of the
pair, and each probability is aligned to it and added as it leaves its
pipeline, then rounded once. The tile is handed over 31 cycles after the
page's last score is taken from the link.

The value accumulator pairs each P tile with the next V page item, reads the
V strips, and updates the accumulator rows. Row ``h * d / 8 + e`` holds
elements ``8 e`` to ``8 e + 7`` of head h. Every head of the tile takes the
strip in turn, one strip read a cycle. The partials of a read come out six
cycles after it, together with the accumulator row read one cycle earlier,
through five register stages. The operand registers hold the strip and the
head's 16 probabilities in token order, together with a live bit per token
(attended, not marked zero, non-zero significand) that is formed as the tile
is read. The next stage decodes the elements, forms the lane products and
each lane's exponent key, and finds the largest key of each element over the
16 tokens, which is the element's group reference. A lane product is the
probability significand times a 4-bit significand as two radix-4 rows picked
from P, 2P and 3P, and a carry-select adder sums the rows: the low 20 bits
ripple from bit 0, and the top 8 bits ripple twice, for a carry in of 0 and
of 1, while the low part settles. A lane takes part in the
search only if its token is live and its value is finite and non-zero. The
NaN and infinity flags come from every attended token. The lane registers
hold product, key and sign, about 4,600 flip-flops, and four copies of the
group references, one for each group of four tokens. The third stage aligns
the products to the group reference, reduces the 16 lanes to a carry-save
pair and derives the pack limit of the rounding from the reference.
A BF16 element takes two lanes, one per half of its significand, and the
halves are aligned apart with no carry between them. The low half is shifted
four places further than the high half, so its group reference is four more.
The search adds the four to both candidates of its last comparison, which
leaves a single select behind the maximum. The fourth stage resolves the
pair, joined by the other half's pair at BF16, and registers the magnitude
with its leading-zero count. The fifth rounds the FP32 partial, which meets
the old row at the scale_add adders. The unit retires the V page item after its last strip read and the
tile after its last use. At the job's markers it waits until every update
has been written and raises the end event.

Write-back waits for the head state, the accumulator end event and the
partial stream marker of the job. The head state stays on its link until the
job reports. The partial stream enters through the same skid buffer with
close tied low, so the stream keeps one beat a cycle and no input port
reaches ``partial_ready``. For a merge it first folds the record headers one
head a cycle, then sends each contributing body row straight to the
accumulator add path, one head of one record fetched ahead of its body rows.
It then reads the accumulator rows in output order and runs four lanes, each
an exact 24 x 24 product from radix-4 partial products of a shared operand,
one carry-propagate add and one rounding to FP32 or BF16. Output beats are
assembled in a ring of 16 beats in a macro beat store through the write
mask, and the W channel reads each beat again while ``wready`` is low, so no
flip-flop beat buffer remains. The reciprocal of l is a restoring division,
two quotient bits a cycle, that starts as soon as l is known, so the tail
after the last accumulator update is about 270 cycles at G = 8, d = 128.
The lanes multiply each reciprocal by V_SCALE once per head, and lane 0
rounds that weight to 24 bits with its 10-bit exponent kept. The weights
are held unpacked per head (sign, significand, exponent and flags), so a
subnormal V_SCALE or a weight beyond the FP32 range reaches the output
product whole. A merge stores its FP32 reciprocals in the same form.
After the last write response, or at once after an ABORT, it pulses ``done``
with the error code and the NaN flag.

Raipur-ATTN interface specification
===================================

Raipur-ATTN computes the attention decode step of one sequence for one KV
head. A job takes the queries of G query heads (1 to 8) that share the KV
head, reads every key and value of its token range from a paged KV cache
through one 256-bit AXI4 read port, and writes a normalized BF16 output or an
FP32 partial result through one 256-bit AXI4 write port. A merge job combines
up to 16 partial results into a normalized output. Software writes job
descriptors over APB into a 16-entry queue, and the engine runs them in queue
order.

Every arithmetic step is defined bit-exactly in the Raipur-ATTN numerics
specification. This document covers what is seen at the ports and registers.

Clock and reset
---------------

The block has one clock (``clk``) and one active-low synchronous reset
(``rst_n``). Reset returns every register, queue entry, counter and stream of
the block to its reset value. While ``rst_n`` is low:

- ``s_apb_pready``, ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``,
  ``m_axi_wvalid``, ``m_axi_bready`` and ``irq`` are low;
- no transfer is accepted on any port.

These seven outputs are gated with ``rst_n`` itself, so they are low in every
cycle in which ``rst_n`` is low, starting with the first such cycle and not
waiting for a clock edge. ``s_apb_pslverr`` and ``s_apb_prdata`` are
registers and are zero from the first rising edge at which ``rst_n`` is
low.

An APB access that starts in the first cycle after ``rst_n`` rises completes
normally. An access that is in progress when ``rst_n`` falls does not
complete while ``rst_n`` is low, and reset undoes whatever it changed. In
particular, a ``DOORBELL`` write whose first access-phase cycle has ``rst_n``
low pushes nothing, and ``QUEUE`` reads zero after reset. If
``s_apb_psel`` and ``s_apb_penable`` are still high in the first cycle after
``rst_n`` rises, that cycle is taken as the first cycle of a new access
phase. The access is then carried out on the reset register values and
completes in the next cycle. A ``DOORBELL`` held across reset in this way
queues the all-zero staged descriptor, which completes with a descriptor
error.

The engine is a reset AXI master. Bursts that were outstanding when reset
began are forgotten, so the interconnect port of the copy must be reset with
it and must drop those transactions. A response that arrives after reset for a
burst issued before reset is a protocol violation, and its outcome is
undefined. Each copy has its own reset, and resetting one copy has no effect
on another copy that shares the memory.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``s_apb_pwdata``, ``s_apb_prdata``
     - in, out
     - 32
     - write and read data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write strobes, see registers
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``m_axi_ar*``
     - out
     - AR channel
     - ``arid`` 3, ``araddr`` 40, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2,
       ``arcache`` 4, ``arprot`` 3
   * - ``m_axi_r*``
     - in
     - R channel
     - ``rid`` 3, ``rdata`` 256, ``rresp`` 2, ``rlast`` 1; ``rready`` out
   * - ``m_axi_aw*``
     - out
     - AW channel
     - ``awid`` 3, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2,
       ``awcache`` 4, ``awprot`` 3
   * - ``m_axi_w*``
     - out
     - W channel
     - ``wdata`` 256, ``wstrb`` 32, ``wlast`` 1; ``wready`` in
   * - ``m_axi_b*``
     - in
     - B channel
     - ``bid`` 3, ``bresp`` 2; ``bready`` out
   * - ``irq``
     - out
     - 1
     - level interrupt, see interrupt registers

Every APB access, read or write, has exactly one wait state.
``s_apb_pready`` is low in the first cycle of the access phase and high in the
second, together with ``s_apb_prdata`` and ``s_apb_pslverr``, and it is high
in no other cycle. No access completes without a wait state, and none takes
longer. A read returns the value that the register holds in the first cycle
of the access phase, and a write takes effect at the clock edge that ends
that cycle. Below, the cycle of a write means this first access-phase
cycle. Every register is 32 bits.
Writes with ``s_apb_pstrb`` other than 4'b1111 to a writable register are
refused with ``s_apb_pslverr`` and change nothing. A write to a read-only
register (``ID``, ``QUEUE``, ``REFUSED``, the three counters and
``JOB_STATUS``) completes without ``s_apb_pslverr``, whatever its strobes,
and changes nothing. An access to an address not in the register map
completes with ``s_apb_pslverr`` set, reads return zero, and writes change
nothing.

Registers
---------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - content
   * - 0x000
     - ``ID``
     - RO
     - 0x5250_4131
   * - 0x004
     - ``QUEUE``
     - RO
     - [4:0] occupied entries, [11:8] oldest entry, [19:16] entry that the
       next doorbell fills, [24] full
   * - 0x008
     - ``DOORBELL``
     - WO
     - any write pushes the staged descriptor into the queue
   * - 0x00C
     - ``RETIRE``
     - WO
     - any write frees the oldest entry, which must be done
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - [0] a job completed without error, [1] a job completed with an error
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - [1:0] enables for the two ``IRQ_STATUS`` bits
   * - 0x018
     - ``REFUSED``
     - RO
     - doorbells refused because the queue was full, saturating at
       0xFFFF_FFFF
   * - 0x020
     - ``CNT_CYCLES``
     - RO
     - cycles in which at least one dispatched job is not done
   * - 0x024
     - ``CNT_RBEATS``
     - RO
     - R beats accepted
   * - 0x028
     - ``CNT_SCORE``
     - RO
     - cycles in which the score array starts a row product (see below)
   * - 0x02C
     - ``CNT_CLEAR``
     - WO
     - a write with bit 0 set clears the three counters
   * - 0x040 to 0x090
     - descriptor staging
     - RW
     - see descriptor
   * - 0x100 + 4 i
     - ``JOB_STATUS[i]``
     - RO
     - entry i = 0 to 15: [1:0] state, [5:4] error code, [8] NaN seen

Every register except ``ID`` resets to zero. Reads of a write-only register
return zero. Counters are 32 bits and wrap.
A write to ``CNT_CLEAR`` with bit 0 set has priority over the events of its
own cycle. An R beat, score event or busy cycle in the cycle of the write is
lost, and counting resumes in the next cycle, the one in which
``s_apb_pready`` is high.

A job is dispatched when the read side takes it. ``CNT_CYCLES`` counts a job
from the cycle after it is dispatched up to and including the cycle that
ends with the edge at which its ``JOB_STATUS`` state changes to done. A
cycle in which several jobs are counted adds one. Dispatch is not seen at
the ports, but it takes place no earlier than the third cycle after the
cycle of the job's ``DOORBELL`` write and before the job's first read other
than a block-table read is requested on the AR channel. Descriptor-error
jobs are never dispatched and are not counted.

The score array takes one head of one attended key row a cycle (two heads at
FP8 with d = 64, half a row at BF16 with d = 128). ``CNT_SCORE`` therefore
grows by exactly these amounts for each attended page with n attended rows
of an attention job that completes without error:

.. list-table::
   :header-rows: 1

   * - format and d
     - row products per page
   * - FP8, d = 128
     - n G
   * - FP8, d = 64
     - n ceil(G / 2)
   * - BF16, d = 64
     - n G
   * - BF16, d = 128
     - 2 n G

Merge jobs and descriptor-error jobs add nothing. An attention job with a
write error adds the same amounts as one without error, because it computes
its whole output. A job with a read error adds at most these amounts.

Descriptor
----------

The staging registers hold one descriptor. A doorbell copies them into the
queue and leaves them unchanged, so a second job that differs in one field
needs one register write and a doorbell.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - content
   * - 0x040
     - ``CFG``
     - [1:0] op (0 normalized attention, 1 partial attention, 2 merge),
       [5:4] KV format (0 FP8 E4M3, 1 BF16), [15:8] head dimension d,
       [19:16] G, [24] interrupt enable
   * - 0x044
     - ``TOK_BEGIN``
     - first token of the job
   * - 0x048
     - ``TOK_END``
     - one past the last token of the job
   * - 0x04C
     - ``WIN_BEGIN``
     - first token of the sliding window, 0 for none
   * - 0x050, 0x054
     - ``BT_ADDR``
     - block table address, bits [31:0] then [39:32]
   * - 0x058, 0x05C
     - ``K_BASE``
     - K cache base
   * - 0x060, 0x064
     - ``V_BASE``
     - V cache base
   * - 0x068
     - ``PAGE_STRIDE``
     - bytes between physical pages
   * - 0x06C
     - ``K_SCALE``
     - FP32 key dequantization scale
   * - 0x070
     - ``V_SCALE``
     - FP32 value dequantization scale
   * - 0x074, 0x078
     - ``Q_ADDR``
     - query address
   * - 0x07C, 0x080
     - ``OUT_ADDR``
     - output address (normalized output or partial record)
   * - 0x084, 0x088
     - ``PART_ADDR``
     - address of partial record 0 of a merge
   * - 0x08C
     - ``PART_COUNT``
     - [4:0] number of partial records of a merge
   * - 0x090
     - ``PART_STRIDE``
     - bytes between partial records of a merge

Bits above a field's width read back as zero and have no effect on the job.
The high address registers hold bits [39:32] in bits [7:0].

A descriptor that breaks any check below completes with a descriptor error
and touches no memory:

- op is 3;
- KV format is 2 or 3 (checked for every op);
- d is neither 64 nor 128;
- G is 0 or above 8;
- for attention: ``TOK_END`` below ``TOK_BEGIN``; ``BT_ADDR``, ``K_BASE``,
  ``V_BASE`` or ``PAGE_STRIDE`` not a multiple of 256; ``Q_ADDR`` not a
  multiple of 128;
- for normalized attention and merge: ``OUT_ADDR`` not a multiple of 128;
- for partial attention: ``OUT_ADDR`` not a multiple of 256;
- for merge: ``PART_COUNT`` of 0 or above 16; ``PART_ADDR`` or
  ``PART_STRIDE`` not a multiple of 256.

Fields that an op does not use are not checked.

Job queue and status
--------------------

The queue is a ring of 16 entries. A doorbell fills the entry named in
``QUEUE`` [19:16] and advances that index. An entry stays occupied from its
doorbell until software retires it, so a completed job's status and error code
stay readable until software has seen them. A doorbell while all 16 entries
are occupied is refused with ``s_apb_pslverr``, changes no entry and
increments ``REFUSED``. A write to ``RETIRE`` frees the oldest entry if its
state is done. If the queue is empty or the oldest entry is not done, the
write is refused with ``s_apb_pslverr`` and changes nothing.

.. list-table::
   :header-rows: 1

   * - state
     - code
     - meaning
   * - free
     - 0
     - not occupied (error code and NaN flag read zero)
   * - queued
     - 1
     - waiting for the compute side
   * - running
     - 2
     - the compute side is working on it
   * - done
     - 3
     - complete; error code and NaN flag are final

.. list-table::
   :header-rows: 1

   * - error code
     - value
     - cause and effect
   * - none
     - 0
     - the job wrote its whole output
   * - descriptor
     - 1
     - a descriptor check failed; no memory access
   * - read
     - 2
     - a read of the job returned SLVERR or DECERR; nothing is written
   * - write
     - 3
     - a write of the job returned SLVERR or DECERR; every write burst of the
       job is still issued

SLVERR or DECERR on any R beat of a job gives the read error, whatever the
other beats of that burst return.

Jobs complete in queue order, each one only after the jobs ahead of it. A
descriptor-error job completes when it reaches the compute side, without
waiting for anything else. A job with a read error completes only after every
read burst that was issued for it has returned its last beat, so no response
of that job can reach a later job. A job without a read error completes only
after the write response of its last write burst. The NaN flag is set when
any element of the job's output, or any m, l or body element of its partial
record, is a NaN. A job with a descriptor or read error writes no output,
so its NaN flag is clear.

Interrupt
---------

When a job with its interrupt-enable bit completes, ``IRQ_STATUS`` bit 0 (no
error) or bit 1 (any error) is set. Writing 1 to a bit clears it. If a set and
a clear meet in one cycle, the bit stays set. The bit is set at the same
clock edge at which the job's ``JOB_STATUS`` state changes to done.
``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero, with no
register in between. When a completion and an ``IRQ_ENABLE`` write fall in
one cycle, both registers take their new values at the same edge, and
``irq`` follows the new values from the next cycle.

Job semantics
-------------

An attention job attends the tokens ``[max(TOK_BEGIN, WIN_BEGIN), TOK_END)``.
That range may be empty, in which case every head is empty: a normalized job
writes zeros and a partial job writes empty heads. Token t lies in logical
page t / 16, row t mod 16.

A merge job reads ``PART_COUNT`` partial records of G heads of d elements
and writes the normalized output. The numerics specification defines both
results exactly.

Memory layout
-------------

Every multi-byte value is little-endian. All element positions below are
byte offsets.

.. list-table::
   :header-rows: 1

   * - object
     - layout
   * - block table
     - 32-bit physical page numbers; entry p, at ``BT_ADDR + 4 p``, names the
       physical page of logical page p. Two entries may name the same page.
   * - K row
     - token row r of physical page n starts at
       ``K_BASE + n * PAGE_STRIDE + r * d * e``, e = 1 for FP8 and 2 for
       BF16; element j at ``+ j * e``
   * - V row
     - the same with ``V_BASE``
   * - query
     - element j of head h at ``Q_ADDR + 2 (h d + j)``, BF16
   * - normalized output
     - element j of head h at ``OUT_ADDR + 2 (h d + j)``, BF16
   * - partial record
     - header of 256 bytes: m of head h (FP32) at ``+ 4 h``, l of head h at
       ``+ 32 + 4 h`` for h = 0 to 7, zero from byte 64 to 255; body element j
       of head h (FP32) at ``+ 256 + 4 (h d + j)``
   * - merge input
     - partial record i at ``PART_ADDR + i * PART_STRIDE``

Addresses are computed modulo 2^40. ``n * PAGE_STRIDE`` is the full 64-bit
product, truncated to 40 bits when added. In a partial record, heads from G
to 7 have m = minus infinity and l = 0.

AXI reads
---------

Every read burst is INCR with ``arsize`` 5 (32 bytes), ``arlen`` 0 to 7,
``arcache`` 4'b0011 and ``arprot`` 3'b000. A burst never crosses a 256-byte
boundary. ``m_axi_rready`` is high in every cycle in which ``rst_n`` is high,
the first cycle after reset included. Bursts use
``arid`` 0 to 7 and up to 32 bursts are outstanding. Responses to different
IDs may return in any order and their beats may interleave. The data of each
beat is used only when its burst has its turn in issue order.

A job reads exactly the following, each byte at most once:

- block table: the aligned 256-byte blocks that hold an entry of a logical
  page with at least one attended token, in address order, each as one
  8-beat burst;
- query: the ``2 G d`` bytes from ``Q_ADDR``;
- keys and values: for each attended page in token order, the K bursts then
  the V bursts of that page. A K burst covers 256 bytes of the page, and the
  bursts that hold an attended row are read. V likewise;
- merge: the first 64 bytes of each partial record in index order, then the
  ``4 G d`` body bytes of each record in index order.

Two entries that name the same physical page cause that page's bursts to be
read once for each logical page. Block-table blocks are read ahead of the
pages that use them. Nothing else is read. A job with a read error may stop
at any point of this list.

A job's reads may start before earlier jobs complete, so the inputs of a job
must not overlap the output of an earlier job in the queue. If they do, the
data read is undefined, but the job still completes. Block-table reads run
at most one job ahead: once every block-table read of a job has been issued,
the block-table reads of the next job that reads at all (descriptor-error
jobs read nothing) may be issued before the other reads of the first job. Every other read of a job follows every read of the jobs
before it. A merge job is the one exception to the overlap rule. It issues
its first read only after every earlier job of the queue is done, so it
reads partial records written by earlier jobs of the same copy.

AXI writes
----------

Every write burst is INCR with ``awid`` 0, ``awsize`` 5, ``awcache``
4'b0011 and ``awprot`` 3'b000, and never crosses a 256-byte boundary. Every
write strobe is set. At most 4 write bursts are outstanding, counted from
the cycle in which ``m_axi_awvalid`` rises for a burst to its B handshake.
``m_axi_bready`` is high in every cycle in which ``rst_n`` is high.

The W beats of a burst never wait for its AW handshake. ``m_axi_wvalid``
rises for the first beat of a burst no earlier than the cycle after the one
in which ``m_axi_awvalid`` first goes high for that burst, and from then on
the beats go out as store data and ``m_axi_wready`` allow, whether or not
``m_axi_awready`` has been seen. A slave may therefore hold
``m_axi_awready`` low until it sees ``m_axi_wvalid``, or until ``m_axi_wlast``.

A job writes in ascending address order:

- normalized output: the ``2 G d`` bytes from ``OUT_ADDR``;
- partial output: the 256-byte header, then the ``4 G d`` body bytes.

A job with a descriptor or read error writes nothing. The bytes of a job's
output are written exactly once, and no byte outside the output is written.

Performance
-----------

A 200-cycle memory keeps the read port at least 85% busy for FP8 keys and
values, d = 128 and G = 1 to 4 over a 4,096-token job, and the score array
at least 90% busy at G = 8. Both are measured from dispatch to completion as
``CNT_RBEATS / CNT_CYCLES`` and ``CNT_SCORE / CNT_CYCLES``.

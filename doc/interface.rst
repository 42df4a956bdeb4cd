Shrike-ATTN interface specification
===================================

Shrike-ATTN is a sparse decode-attention engine. Software places 64-byte job
descriptors on a ring in memory and writes a doorbell register. For an attend
job the engine scores every page of a context from its key summary (pass 1),
keeps the best k pages plus five forced ones, runs exact attention over those
pages for up to four query heads (pass 2) and writes the BF16 output. An append
job folds one new key into its page's summary. Each job ends with a 64-byte
completion record on a second ring and, if asked, an interrupt.

This document gives what is visible at the ports, in the registers and in
memory, and the arithmetic to the bit. The block runs on one clock (``clk``,
400 MHz target) with one active-low reset.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - Clock for the whole block and both interfaces
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset of the block and of both interfaces
   * - ``m_axi_aw*``
     - out
     -
     - AXI4 write address: ``awid`` (6), ``awaddr`` (40), ``awlen`` (8),
       ``awsize`` (3), ``awburst`` (2), ``awcache`` (4), ``awprot`` (3),
       ``awvalid``; ``awready`` in
   * - ``m_axi_w*``
     - out
     -
     - ``wdata`` (512), ``wstrb`` (64), ``wlast``, ``wvalid``; ``wready`` in
   * - ``m_axi_b*``
     - in
     -
     - ``bid`` (6), ``bresp`` (2), ``bvalid``; ``bready`` out
   * - ``m_axi_ar*``
     - out
     -
     - ``arid`` (6), ``araddr`` (40), ``arlen`` (8), ``arsize`` (3),
       ``arburst`` (2), ``arcache`` (4), ``arprot`` (3), ``arvalid``;
       ``arready`` in
   * - ``m_axi_r*``
     - in
     -
     - ``rid`` (6), ``rdata`` (512), ``rresp`` (2), ``rlast``, ``rvalid``;
       ``rready`` out
   * - ``s_apb_*``
     - in
     -
     - APB4: ``psel``, ``penable``, ``pwrite``, ``paddr`` (12), ``pwdata``
       (32), ``pstrb`` (4), ``pprot`` (3)
   * - ``s_apb_prdata``, ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 32, 1, 1
     - APB4 responses
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled cause is set

AXI rules
~~~~~~~~~

Every burst is INCR (``axburst`` = 1) of 64-byte beats (``axsize`` = 6) with 1
to 8 beats, and never crosses a 512-byte boundary. ``axcache`` is 4'b0011 and
``axprot`` is 0. Every write uses ID 0 and has all strobes set. W bursts are
sent in the order of their AWs; as AXI4 allows, a W beat can be sent before
its AW. Read IDs are the reorder-buffer slot numbers (0 to 63).
Up to 64 reads can be outstanding. The block accepts R beats of different IDs
in any order and interleaved. ``bready`` is low from reset until the unit
clocks first run (see Power) and high from then on, also while the clocks are
stopped. ``rready`` is also low until the unit clocks first run. From then on
it is low for at most one consecutive cycle, one beat before a write skid
buffer of the reorder buffer could overflow.

Reset
~~~~~

``rst_n`` asserts asynchronously and is released inside the block through a
two-flop synchronizer. It is the reset of the AXI and APB interfaces too, so the
memory system must be reset with the block: transactions outstanding at reset
are abandoned, and a response that arrives for them afterwards is a protocol
violation. From the assertion of ``rst_n``, ``arvalid``, ``awvalid``,
``wvalid``, ``rready``, ``bready``, ``pready``, ``pslverr`` and ``irq`` are low
at every rising edge of ``clk`` up to the third after ``rst_n`` rises. An APB
access started before then is held with ``pready`` low and completes at the
fourth. After reset every register has its reset value, no job is in flight
and the unit clocks are stopped.

Registers
---------

Registers are 32 bits wide at 4-byte offsets. Accesses complete with no wait
states. A write must have all four ``pstrb`` bits set. A write to any register
with any other strobe pattern changes nothing and answers ``pslverr``. An
access to an offset not listed answers ``pslverr`` and reads zero. A write with
all strobes set to a read-only register is ignored and answers OKAY. ``pprot``
is ignored. Reserved bits read zero and ignore writes. Every register resets to
zero except ``ID``, ``VERSION`` and ``STATUS.ASLEEP``, so both rings are off
until software programs them.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5348_5241
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ``ENABLE``: fetch and dispatch descriptors. Cleared by the block on
       a fatal halt. [1] ``CLEAR_COUNTERS``: write 1 to zero the performance
       counters, reads 0
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ``BUSY``: a job in flight or a descriptor fetched or being fetched.
       With ``ENABLE`` set and no halt under way, a posted descriptor counts
       from the third edge after the write that posts it or sets ``ENABLE``.
       [1] ``HALTED``: fatal halt, cleared by writing ``ENABLE`` = 1.
       [2] ``ASLEEP``: unit clocks stopped. [6:4] ``IN_FLIGHT``: jobs in flight
   * - 0x010
     - ``DESC_BASE_LO``
     - RW
     - Descriptor ring base [31:6]; bits [5:0] read zero
   * - 0x014
     - ``DESC_BASE_HI``
     - RW
     - Descriptor ring base [39:32] in [7:0]
   * - 0x018
     - ``DESC_SIZE``
     - RW
     - [15:0] entries, 2 to 65,535. A write also sets ``DESC_HEAD`` and
       ``DESC_TAIL`` to 0. A write of 0 or 1 is refused with ``pslverr``
   * - 0x01C
     - ``DESC_HEAD``
     - RO
     - [15:0] index of the next descriptor the block will consume
   * - 0x020
     - ``DESC_TAIL``
     - RW
     - [15:0] index after the last posted descriptor (doorbell). A value of
       ``DESC_SIZE`` or more is ignored and answers OKAY
   * - 0x024
     - ``COMP_BASE_LO``
     - RW
     - Completion ring base [31:6]; bits [5:0] read zero
   * - 0x028
     - ``COMP_BASE_HI``
     - RW
     - Completion ring base [39:32] in [7:0]
   * - 0x02C
     - ``COMP_SIZE``
     - RW
     - [15:0] entries, 2 to 65,535. A write also sets ``COMP_HEAD`` and
       ``COMP_TAIL`` to 0. A write of 0 or 1 is refused with ``pslverr``
   * - 0x030
     - ``COMP_HEAD``
     - RW
     - [15:0] index of the next record software will read. A value of
       ``COMP_SIZE`` or more is ignored and answers OKAY
   * - 0x034
     - ``COMP_TAIL``
     - RO
     - [15:0] index after the last record written
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - [0] ``DONE``: a record was written for a descriptor with the ``IRQ``
       flag. [1] ``ERROR``: a record with a nonzero status was written.
       [2] ``FATAL``: the block halted
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - [2:0] one enable per cause of ``IRQ_STATUS``
   * - 0x050
     - ``ERR_ADDR_LO``
     - RO
     - Address [31:0] of the burst of the first failing response since the
       last clear
   * - 0x054
     - ``ERR_ADDR_HI``
     - RO
     - Address [39:32] in [7:0]
   * - 0x058
     - ``ERR_INFO``
     - RW
     - [0] ``VALID``, [1] ``WRITE``, [3:2] ``RESP``, [5:4] ``JOB`` (tag of
       the job that issued the failing read or write, undefined for a
       descriptor read), [11:8] ``SOURCE``: read class or write client
       (tables below). Any write clears ``VALID`` so that the next failure is
       recorded. The other fields and ``ERR_ADDR_*`` keep their values until
       then
   * - 0x05C
     - ``FATAL_INFO``
     - RO
     - [15:0] ring index of the descriptor or completion slot that failed,
       [16] 0 for a descriptor read, 1 for a completion write
   * - 0x060
     - ``PERF_PASS1``
     - RO
     - Cycles the page walker spent in pass 1
   * - 0x064
     - ``PERF_PASS2``
     - RO
     - Cycles the page walker spent in pass 2
   * - 0x068
     - ``PERF_READ_BEATS``
     - RO
     - R beats accepted
   * - 0x06C
     - ``PERF_JOBS``
     - RO
     - Completion records written

``DESC_BASE_*``, ``DESC_SIZE``, ``COMP_BASE_*`` and ``COMP_SIZE`` can be
written only while ``ENABLE`` is 0 and ``BUSY`` is 0; other writes to them are
ignored and answer ``pslverr``. The counters wrap at 2^32, and a clear wins
over a count in the same cycle. ``PERF_JOBS`` counts records answered OKAY. ``PERF_PASS1``
counts the cycles from the issue of a job's first pass-1 read to the receipt of
its last selected page from the selector, and ``PERF_PASS2`` the cycles from
the first pass-2 read to the issue of the job's last read.

A read returns the register values of the cycle before ``pready`` rises,
which is its setup phase, so it sees every change made at the edge that
starts that cycle or earlier. A record's B handshake updates ``COMP_TAIL`` and
``IRQ_STATUS.DONE`` or ``ERROR`` at the first edge after the handshake, a
failing R beat or B response reaches the error capture registers at the second
edge after its handshake, and ``STATUS.ASLEEP`` sets at the last edge at which
the unit clocks tick before they stop.

``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``. A cause set in the same cycle
as a write-one-to-clear of that bit stays set.

Rings
-----

Both rings are arrays of 64-byte entries at ``BASE + 64 × index``. The
descriptor ring is empty when ``DESC_HEAD`` equals ``DESC_TAIL``. Software
posts a descriptor by writing it to memory and then writing the new tail, and
must leave one entry free, so at most ``DESC_SIZE`` − 1 descriptors are
posted. The block holds up to four jobs in flight in its job table, each with a
tag from 0 to 3, and prefetches up to two descriptors past them. Tags are
given in turn: the first job taken into the job table after reset gets tag 0,
the next tag 1, and so on modulo 4. A job that fails validation takes a tag
like any other, and a descriptor discarded at a halt takes none.
``DESC_HEAD`` advances when a descriptor is taken into the job table, so an
entry before ``DESC_HEAD`` can be reused.

The block writes completion records at ``COMP_TAIL`` in job order. It reserves a
completion slot for every job when the job enters the job table and never holds
more than ``COMP_SIZE`` − 1 unread records plus reserved slots, counting from
``COMP_HEAD``. When no slot is free, dispatch waits and nothing is overwritten.

Descriptor
~~~~~~~~~~

Little-endian 32-bit words. Reserved bits are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - ``OPCODE``: 1 attend, 2 append
   * - 0
     - [8]
     - ``PAGE_LIST``: write the selected-page list (attend)
   * - 0
     - [9]
     - ``IRQ``: set ``IRQ_STATUS.DONE`` when the record is written
   * - 1
     - [31:0]
     - ``COOKIE``, echoed in the completion record
   * - 2
     - [2:0]
     - ``HEADS`` H, 1 to 4 (attend)
   * - 2
     - [24:16]
     - ``TOPK`` k, 1 to 256 (attend)
   * - 3
     - [17:0]
     - ``LENGTH`` L in tokens, 1 to 131,072 (attend)
   * - 4, 5
     - [31:0], [7:0]
     - ``BLOCK_TABLE`` address, 256-byte aligned
   * - 6, 7
     - [31:0], [7:0]
     - ``POOL`` (frame pool base), 512-byte aligned
   * - 8, 9
     - [31:0], [7:0]
     - ``QUERY`` address, 256-byte aligned (attend)
   * - 10, 11
     - [31:0], [7:0]
     - ``OUTPUT`` address, 256-byte aligned (attend)
   * - 12, 13
     - [31:0], [7:0]
     - ``PAGE_LIST`` address, 64-byte aligned (attend with ``PAGE_LIST``)
   * - 14
     - [12:0]
     - ``APPEND_PAGE``: logical page (append)
   * - 14
     - [19:16]
     - ``APPEND_SLOT``: token slot 0 to 15 (append)

The page count of an attend job is n = ceil(L / 16) and the last page holds
L − 16(n − 1) valid tokens.

Validation
~~~~~~~~~~

A descriptor is checked when it enters the job table. The first rule that fails
gives the status, and the job then issues no memory traffic. Its record is
still written in job order.

#. ``OPCODE`` is 1 or 2, else ``BAD_OPCODE``.
#. Attend only: 1 ≤ H ≤ 4 (``BAD_HEADS``), 1 ≤ k ≤ 256 (``BAD_TOPK``),
   1 ≤ L ≤ 131,072 (``BAD_LENGTH``).
#. Alignment as in the table above, for the addresses the opcode uses
   (``BAD_ALIGN``). ``PAGE_LIST`` is checked only when its flag is set.
#. Range (``BAD_ADDRESS``): each region the job touches must end at or below
   2^40. For an attend these are the block table (4n bytes), the query and the
   output (256H bytes each) and, with the flag, the page list
   (64 × ceil(s / 32) bytes, s = min(n, k + 5)). For an append it is the block
   table up to and including entry ``APPEND_PAGE``.

Completion record
~~~~~~~~~~~~~~~~~

One 64-byte beat at ``COMP_BASE + 64 × index``. Bits not listed are zero.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - ``COOKIE``
   * - 1
     - [7:0]
     - ``STATUS``
   * - 1
     - [11:8]
     - ``OPCODE`` as given in the descriptor
   * - 1
     - [31:16]
     - ``DESC_INDEX``: ring index of the descriptor
   * - 2
     - [13:0]
     - ``PAGES``: min(n, k + 5) for an attend that ends with status 0, else 0

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Code
     - Meaning
   * - 0x00
     - Success
   * - 0x01 to 0x06
     - ``BAD_OPCODE``, ``BAD_HEADS``, ``BAD_TOPK``, ``BAD_LENGTH``,
       ``BAD_ALIGN``, ``BAD_ADDRESS``
   * - 0x08
     - ``ADDRESS_FAULT``: a frame address from the block table ends past 2^40
   * - 0x10 + c
     - Read answered SLVERR, class c
   * - 0x20 + c
     - Read answered DECERR, class c
   * - 0x30 + w
     - Write answered SLVERR, write point w
   * - 0x40 + w
     - Write answered DECERR, write point w

Read classes c: 1 block table in pass 1, 2 block table in pass 2, 3 block table
of an append, 4 query, 5 summary, 6 key (K), 7 value (V), 8 append key, 9
append summary. Class 0 is a descriptor. Write points w: 1 output, 2 summary, 3
page list, 4 completion. ``ERR_INFO.SOURCE`` uses the same class numbers for
reads and w − 1 for writes.

Memory layouts
--------------

All multi-byte values are little-endian. BF16 values are 16 bits.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Object
     - Layout
   * - Block table
     - 32-bit frame numbers, entry i at ``BLOCK_TABLE + 4i``, 16 to a beat
   * - Frame
     - At ``POOL + 8704 × frame``. K at +0 (4,096 bytes), V at +4,096 (4,096
       bytes), summary at +8,192 (512 bytes). The frame is an address fault
       when ``POOL + 8704 × (frame + 1)`` exceeds 2^40
   * - K and V
     - Token-major: token t at +256t, channel c at +2c. Beat g of a token
       holds channels 32g to 32g + 31
   * - Summary
     - 8 beats. Beat j holds min of channels 16j to 16j + 15 in bytes 0 to 31
       (channel 16j + i at byte 2i) and their max in bytes 32 to 63
   * - Query, output
     - H rows of 256 bytes, head h at +256h, channel c at +2c
   * - Page list
     - 16-bit logical page numbers in ascending order, 32 to a beat, beat b
       at ``PAGE_LIST + 64b``. Unused entries of the last beat are 0xFFFF

Attend job
----------

Selection
~~~~~~~~~

Page 0 and pages n − 4 to n − 1 are always selected. When n ≤ k + 5 every page
is selected and pass 1 is skipped. Otherwise pass 1 scores pages 1 to n − 5 and
the k pages with the highest scores are selected. A higher score wins, NaN
ranks below every number, +0, −0 and subnormal scores are all equal to zero,
and among equal scores the lower page index wins. The selected pages are processed in ascending order.

Reads
~~~~~

The block issues every read of a job before any read of the next job. Within a
job it reads:

* the query, one 4-beat burst per head;
* in pass 1, block-table beats 0 to floor((n − 5) / 16) in ascending order, in
  bursts of up to four beats, each aligned to four beats, and one 8-beat
  summary read per scored page in ascending page order;
* in pass 2, the block-table beats that hold the selected pages' entries, each
  once and in ascending order, and for each selected page in ascending order
  its K and V as 8 bursts of 8 beats each. K and V bursts go out in page order
  K(0), K(1), V(0), K(2), V(1), and so on to V(last), where the numbers count
  selected pages. K and V of the last page are read whole
  even when it holds fewer than 16 valid tokens.

The order of block-table reads against summary, K and V reads is not specified.
No page is read twice in pass 2 and no page outside the selection is read.

Writes
~~~~~~

With ``PAGE_LIST`` set, the list is written during pass 2 as one-beat bursts.
The output is written after the last V beat as H bursts of 4 beats, head h at
``OUTPUT + 256h``, and only when every page-list write of the job has been
answered OKAY and no read of the job failed. The completion record is written
after the job's last write response.

Append job
----------

An append reads the block-table beat holding entry ``APPEND_PAGE``, then the
key row (4 beats at ``K + 256 × APPEND_SLOT``) and then, when the slot is not
0, the page's summary. It writes the summary back as one 8-beat burst. For
slot 0 the new summary has min = max = key. Otherwise each channel's min and
max are merged with the key by the BF16 rules below.

Two appends, or an append and a later attend, on the same frame are ordered by
job order: a summary read of a frame waits while an earlier append to that
frame has its summary write outstanding. An append that fails writes nothing.
Because slot 0 rebuilds the summary from one key, software must retry a failed
append by reissuing every append of that page from the failed slot upwards, in
slot order.

Errors and halt
---------------

A read that answers SLVERR or DECERR ends its job. The block stops issuing
reads for the job, lets the reads already issued complete, and writes no
output and no summary. The first failing beat in issue order gives the status,
with its own response. A job that fails this way can still write some or all
of its page list. A page-list write error ends the job in the same way with its
own status. A failing read gives the status also when a page-list write of the
job fails. An output or summary write error ends the job with its write
status. An address fault ends the job with ``ADDRESS_FAULT`` unless a read
issued before it failed. Other jobs in flight are not affected. Every error is
recorded in the error capture registers if they hold no earlier error, with the
tag of the job that issued the failing read or write in ``ERR_INFO.JOB``.

A descriptor read error and a completion write error are fatal. The block stops
fetching and dispatching, discards prefetched descriptors that were not taken
into the job table, and sets ``DESC_HEAD`` to the first descriptor not taken.
After a descriptor read error, at most one descriptor read follows the failing
one, for the next ring entry. After a completion write error, descriptor reads
are still presented up to the fifth edge after the failing B handshake when
there is no AR backpressure and a read ID is free. Such a read is discarded,
and its descriptor is read again when fetching resumes.
Jobs already in the job table run to completion and write their records. When
none is left, ``CTRL.ENABLE`` clears, ``STATUS.HALTED`` and
``IRQ_STATUS.FATAL`` set, and ``FATAL_INFO`` names the failing descriptor or
completion slot. A failed completion slot is counted in ``COMP_TAIL`` like a
written one, but raises neither ``DONE`` nor ``ERROR``. When the capture was
empty, ``ERR_INFO.JOB`` then holds the tag of the job whose record failed.
``FATAL_INFO`` keeps the first failure of a halt, and the halt completes only
when no descriptor read is outstanding either. Software clears ``FATAL`` and
writes ``ENABLE`` = 1, and fetching resumes at ``DESC_HEAD``. A write of
``ENABLE`` = 1 while a halt drains sets the bit but does not restart fetching,
and the end of the drain clears it.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - ``DESC_TAIL`` write while a fetch is under way
     - The new tail is used from the next cycle. The fetch under way is not
       affected, and descriptors up to the new tail are fetched in ring order
   * - Completion ring full
     - Dispatch waits for ``COMP_HEAD`` to move. Nothing is overwritten
   * - Summary write against a summary read of the same frame
     - The read waits until the write's B response, so it returns the new
       summary. A read of an earlier job is issued first and returns the old
       summary
   * - Output write against page-list writes of the same job
     - The output waits for every page-list B response
   * - ``CTRL.ENABLE`` cleared with jobs in flight
     - Fetching stops. Descriptor reads are still presented up to the fourth
       edge after the write when there is no AR backpressure and a read ID is
       free. Their jobs run, like the jobs in the job table and the
       descriptors already fetched
   * - Two jobs on the same output buffer
     - Written in job order
   * - Cause set against a write-one-to-clear
     - The cause stays set
   * - New failure against a write of ``ERR_INFO``
     - The new failure stays captured
   * - A failing read and a failing write that reach the error capture in
       one cycle
     - The read is captured and the write is not

Power
-----

Every unit except the front end runs on its own gated clock. The clocks run
while a descriptor is posted (with ``ENABLE`` set), being fetched or held, a
job is in flight, or any read, W beat or B response is outstanding, and stop
otherwise. They also tick at every edge while ``rst_n`` is low and at the
first two after it rises, so that every unit's flops reset. All unit clocks
start and stop together. They tick from the second edge after the register
write that posts a descriptor or sets ``ENABLE`` with one posted, and no later
than the third edge after the last R beat or B response they stop. Writes
that post nothing (``CTRL`` with an empty ring, a ``DESC_TAIL`` equal to
``DESC_HEAD`` or out of range, ``COMP_HEAD``, the interrupt registers) do not
wake the block. No flop outside the front end is
enabled while the block is idle, and the SRAM chip enables are low.

Arithmetic
----------

Formats and rules
~~~~~~~~~~~~~~~~~

All arithmetic is IEEE binary32 (FP32) inside, with BF16 inputs and outputs.
Every operation below rounds to nearest even. In addition:

* A subnormal input is taken as zero of its sign.
* A result whose magnitude after rounding, with the exponent range taken as
  unbounded, is below 2^-126 becomes zero of its sign. A result of 2^128 or
  more becomes infinity of its sign.
* A NaN result is the canonical NaN (FP32 0x7FC00000, BF16 0x7FC0). A NaN input
  gives the canonical NaN. Inf − Inf and 0 × Inf give the canonical NaN.
* An exact zero sum is +0, except (−0) + (−0) = −0.
* ``max(a, b)`` is NaN if either is NaN, else the larger, with
  max(+0, −0) = +0.

Operators
~~~~~~~~~

* ``add(a, b)``: FP32 sum, rounded once.
* ``mul(a, b)``: FP32 product of FP32 operands, rounded once. A BF16 operand is
  widened to FP32 exactly. BF16 × BF16 products are therefore exact apart from
  the range rules.
* ``mul_bf16(a, b)``: the exact product of two FP32 values rounded once to BF16,
  with the same range rules at the BF16 precision.
* ``rescale(x, d)`` for an integer d ≥ 0: zero, infinity and NaN are returned
  as they are. A normal x with biased exponent e becomes x with biased
  exponent e − d, or zero of its sign when e − d ≤ 0.

Pass 1
~~~~~~

For a summary beat j, head h and lane i (0 to 15), with channel c = 16j + i:
``v[i] = max(mul(q[h][c], min[c]), mul(q[h][c], max[c]))``. The beat sum is a
balanced tree in index order::

   S = ((((v0+v1)+(v2+v3)) + ((v4+v5)+(v6+v7))) +
        (((v8+v9)+(v10+v11)) + ((v12+v13)+(v14+v15))))

The page bound of head h is ``B = ((S0+S1)+(S2+S3)) + ((S4+S5)+(S6+S7))`` over
the page's beats, and the score is ``max(max(max(B0, B1), B2), B3)`` over the
job's heads 0 to H − 1 in that order.

Logits
~~~~~~

For token t and K beat g, head h: ``p[i] = mul(q[h][32g + i], k[t][32g + i])``
for i = 0 to 31, summed in the balanced tree of 32 in index order (five
levels, pairs (0,1), (2,3) and so on at the first level). The logit is
``(P0 + P1) + (P2 + P3)`` over the token's four beats.

Softmax
~~~~~~~

The scale constant is C = 0x3E0293EE, the FP32 value of log2(e)/sqrt(128).
Per head, s = ``mul(logit, C)``. Tokens of the last page at or past its valid
count are masked: they take no part in the maximum, the sum or the output.

Each head keeps an integer running maximum m, which starts at −512 for every
job. For each page, M is the largest s over the page's unmasked tokens that are
not NaN (−Inf if none), and ``m_new = max(m_old, clamp(ceil(M), −512, 511))``,
with ceil(+Inf) taken as 511 and ceil(−Inf) as −512. The page's shift is
``d = m_new − m_old``. Probabilities are ``prob = exp2(add(s, −m_new))``, where
−m_new is the exact FP32 value of the integer.

The running sum l starts at +0. At each page it becomes ``rescale(l, d)`` and
then adds the page's unmasked probabilities one at a time in token order with
``add``.

exp2
~~~~

For an FP32 x:

* NaN gives the canonical NaN, x ≥ 128 gives +Inf and x < −127 gives +0.
* Otherwise X = floor(x × 2^23) as an integer, n = floor(X / 2^23) and
  F = X − n × 2^23. The table index is i = F >> 17 (6 bits) and the remainder
  r = F mod 2^17.
* u = (r × 2977044472) >> 25, where 2977044472 = round(ln 2 × 2^32).
* w = 2^30 + u + ((u × u) >> 31).
* M = (T[i] × w) >> 30, where T[i] = round(2^(i/64) × 2^30).
* The result is M × 2^(n − 30), rounded once to FP32 with the range rules.

All shifts truncate. The relative error against 2^x is below 2^-20.

Output
~~~~~~

Each head has 128 FP32 accumulators, which start at +0. Before the first token
of a page each accumulator becomes ``rescale(acc, d)`` with its head's shift.
Each unmasked token t then adds ``mul(v[t][c], prob[t][h])`` with ``add``, in
token order.

After the last page, each head's reciprocal is formed from l:

* l zero gives +Inf, l infinite gives +0 and l NaN gives the canonical NaN.
* Otherwise, with l = (−1)^s × 1.f × 2^(e−127), the seed r0 has sign s,
  biased exponent 253 − e and significand R[f >> 16] / 2^23, where
  R[i] = round(2^24 / (1 + (2i + 1) / 256)) for i = 0 to 127. A biased
  exponent of 0 or less makes r0 zero of its sign.
* ``r = mul(r0, add(2.0, −mul(l, r0)))``.

The output is ``mul_bf16(acc, r)`` for each channel.

Append merge
~~~~~~~~~~~~

Key and summary values are BF16. A subnormal is taken as zero of its sign and
a NaN as the canonical NaN 0x7FC0. The new min of a channel is the smaller of
the old min and the key, the new max the larger of the old max and the key.
Either is the canonical NaN if one of its two inputs is NaN. −0 is smaller than
+0. For slot 0 min and max are the key after the same treatment.

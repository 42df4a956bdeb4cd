Shrike-KVQ interface specification
==================================

Shrike-KVQ is an FP8 quantizer for KV-cache pages. Software places 64-byte
job descriptors on a ring in memory and writes a doorbell register. For every
page of a job the block reads the page's BF16 keys (K) and values (V) from a
source frame in the attention engine's frame format, and writes them to a
destination frame as FP8 codes in the job's format (E4M3 or E5M2), with one
power-of-two scale for K and one for V and the keys' per-channel minimum and
maximum codes in a trailer. Each job ends with a 64-byte completion record on
a second ring and, if asked, an interrupt.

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
     - AXI4 write address: ``awid`` (7), ``awaddr`` (40), ``awlen`` (8),
       ``awsize`` (3), ``awburst`` (2), ``awcache`` (4), ``awprot`` (3),
       ``awvalid``; ``awready`` in
   * - ``m_axi_w*``
     - out
     -
     - ``wdata`` (512), ``wstrb`` (64), ``wlast``, ``wvalid``; ``wready`` in
   * - ``m_axi_b*``
     - in
     -
     - ``bid`` (7), ``bresp`` (2), ``bvalid``; ``bready`` out
   * - ``m_axi_ar*``
     - out
     -
     - ``arid`` (7), ``araddr`` (40), ``arlen`` (8), ``arsize`` (3),
       ``arburst`` (2), ``arcache`` (4), ``arprot`` (3), ``arvalid``;
       ``arready`` in
   * - ``m_axi_r*``
     - in
     -
     - ``rid`` (7), ``rdata`` (512), ``rresp`` (2), ``rlast``, ``rvalid``;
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
``axprot`` is 0. Every write has all strobes set and uses ID 0, so write
responses return in the order of the AWs. W bursts are sent in the order of
their AWs.

Read IDs:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``arid``
     - Reads
   * - 0 to 63
     - Page data: half-slot s, burst b of the half has ID 8s + b. Every page
       read is an 8-beat burst
   * - 64
     - Descriptors, one beat each, up to eight outstanding
   * - 65
     - Block-table beats, bursts of one beat, up to eight outstanding (four
       pairs, see Reads)

A page read ID is reused only after the last beat of its earlier burst has
arrived. Reads on IDs 64 and 65 return in issue order on their ID, so at most
80 reads are outstanding. The block accepts R beats of
different IDs in any order and interleaved. It reserves room for every beat
before it issues the read, so ``rready`` never waits on the block's own
consumers. ``rready`` and ``bready`` are low from reset until the unit clocks
first run after it (see Power) and high from then on, also while the clocks
are stopped.

Bounds in edges count the rising edges of ``clk`` after the edge at which an
event takes place. A read or write is presented at the first edge at which its
``arvalid`` or ``awvalid`` is high, and a bound that ends at a presentation
does not count the edges at which that channel is stalled (valid high and
ready low).

Reset
~~~~~

``rst_n`` asserts asynchronously and is released inside the block through a
two-flop synchronizer. It is the reset of the AXI and APB interfaces too, so
the memory system must be reset with the block: transactions outstanding at
reset are abandoned, and a response that arrives for them afterwards is a
protocol violation. ``arvalid``, ``awvalid``, ``wvalid``, ``rready``,
``bready``, ``pready``, ``pslverr`` and ``irq`` are low while ``rst_n`` is low
and at every rising edge of ``clk`` up to the third after ``rst_n`` rises. An
APB access started before then is held with ``pready`` low and completes at
the fourth. After reset every register has its reset value, no job is in
flight and the unit clocks are stopped.

Registers
---------

Registers are 32 bits wide at 4-byte offsets. Accesses complete with no wait
states. A write must have all four ``pstrb`` bits set. A write to any register
with any other strobe pattern changes nothing and answers ``pslverr``. An
access to an offset not listed answers ``pslverr`` and reads zero. A write
with all strobes set to a read-only register is ignored and answers OKAY.
``pprot`` is ignored. Reserved bits read zero and ignore writes. Every
register resets to zero except ``ID``, ``VERSION`` and ``STATUS.ASLEEP``, so
both rings are off until software programs them.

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
     - 0x5348_4B51
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ``ENABLE``: fetch descriptors. Cleared by the block on a fatal
       halt. When software clears it, fetching stops. Descriptors already
       fetched still run, and so do those whose reads are presented after
       the clearing write, up to the sixth edge after it.
       [1] ``CLEAR_COUNTERS``: write 1 to zero the performance counters,
       reads 0
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ``BUSY``: a job in flight, a record not yet answered, or a
       descriptor fetched or being fetched. A descriptor that the block
       fetches counts from the third edge after the write that posts it or
       sets ``ENABLE``, so every read that completes at the fifth edge after
       that write or later sees ``BUSY`` until the descriptor's record is
       answered or the descriptor is discarded at a halt.
       [1] ``HALTED``: fatal halt, cleared by writing ``ENABLE`` = 1.
       [2] ``ASLEEP``: unit clocks stopped. [7:4] ``IN_FLIGHT``: jobs in flight,
       0 to 8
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
     - [15:0] index of the next descriptor the block will take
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
     - Address [31:0] of the burst of the captured failure (see Errors)
   * - 0x054
     - ``ERR_ADDR_HI``
     - RO
     - Address [39:32] in [7:0]
   * - 0x058
     - ``ERR_INFO``
     - RW
     - [0] ``VALID``, [1] ``WRITE``, [3:2] ``RESP``, [6:4] ``JOB`` (tag of
       the job that issued the failing read or write, undefined for a
       descriptor read), [11:8] ``SOURCE``: read class or write point (see
       Status codes). Any write clears ``VALID`` so that the next failure is
       recorded. The other fields keep their values until then
   * - 0x05C
     - ``FATAL_INFO``
     - RO
     - [15:0] ring index of the descriptor or completion slot that failed,
       [16] 0 for a descriptor read, 1 for a completion write
   * - 0x060
     - ``PERF_PAGES``
     - RO
     - Sum of ``PAGES`` over the completion records, each added in the cycle
       the record is passed to the writer, before its AW
   * - 0x064
     - ``PERF_READ_BEATS``
     - RO
     - R beats accepted
   * - 0x068
     - ``PERF_WRITE_BEATS``
     - RO
     - W beats sent
   * - 0x06C
     - ``PERF_JOBS``
     - RO
     - Completion records written and answered OKAY

``DESC_BASE_*``, ``DESC_SIZE``, ``COMP_BASE_*`` and ``COMP_SIZE`` can be
written only while ``ENABLE`` is 0 and ``BUSY`` is 0. Other writes to them
are ignored and answer ``pslverr``. The counters wrap at 2^32, and a clear
wins over a count in the same cycle.

``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``. A cause set in the same cycle
as a write-one-to-clear of that bit stays set.

A read that completes at the third edge after a record's B handshake or later
sees the record counted in ``COMP_TAIL`` and the ``DONE`` or ``ERROR`` it
raises, one that completes at the fifth edge after a failing R beat or B
response sees the failure in the error capture registers if they take it (see
Errors), and one that completes at the second edge after the last edge the
unit clocks receive sees ``STATUS.ASLEEP`` set.

Rings
-----

Both rings are arrays of 64-byte entries at ``BASE + 64 × index``. The
descriptor ring is empty when ``DESC_HEAD`` equals ``DESC_TAIL``. Software
posts a descriptor by writing it to memory and then writing the new tail, and
must leave one entry free, so at most ``DESC_SIZE`` − 1 descriptors are
posted. The block holds up to eight jobs in flight in its job table, each with
a tag from 0 to 7, and prefetches up to eight descriptors past them, counting
descriptor reads still outstanding. Tags are given in turn: the first job
taken into the job table after reset gets tag 0, the next tag 1, and so on
modulo 8. A job that fails validation takes a tag like any other, and a
descriptor discarded at a halt takes none.
``DESC_HEAD`` advances when a descriptor is taken into the job table, so an
entry before ``DESC_HEAD`` can be reused.

The block writes completion records at ``COMP_TAIL`` in job order. It reserves
a completion slot for every job when the job enters the job table and never
holds more than ``COMP_SIZE`` − 1 unread records plus reserved slots,
counting from ``COMP_HEAD``. When no slot is free, dispatch waits and nothing
is overwritten. A job's tag is free again once its record has been passed to
the writer, which follows the job's last write response and last read and
comes before the record's AW, so a later job can take the tag before the
record is written. ``IN_FLIGHT`` counts jobs from their entry into the job
table until their record is passed to the writer.

Descriptor
~~~~~~~~~~

Little-endian 32-bit words. Reserved bits and words are ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - ``OPCODE``: 1 quantize
   * - 0
     - [9]
     - ``IRQ``: set ``IRQ_STATUS.DONE`` when the record is written
   * - 0
     - [17:16]
     - ``FORMAT``: 0 E4M3, 1 E5M2, for K and V alike
   * - 1
     - [31:0]
     - ``COOKIE``, echoed in the completion record
   * - 2
     - [15:0]
     - ``PAGES`` n, 1 to 65,535
   * - 2
     - [20:16]
     - ``LAST_TOKENS``: valid tokens of page n − 1, 1 to 16
   * - 4, 5
     - [31:0], [7:0]
     - ``SRC_TABLE``: source block table, 64-byte aligned
   * - 6, 7
     - [31:0], [7:0]
     - ``DST_TABLE``: destination block table, 64-byte aligned
   * - 8, 9
     - [31:0], [7:0]
     - ``SRC_POOL``: source frame pool base, 512-byte aligned
   * - 10, 11
     - [31:0], [7:0]
     - ``DST_POOL``: destination frame pool base, 512-byte aligned

Validation
~~~~~~~~~~

A descriptor is checked when it enters the job table. The first rule that
fails gives the status, and the job then issues no memory traffic. Its record
is still written in job order, with ``PAGES`` = 0.

#. ``OPCODE`` is 1, else ``BAD_OPCODE``.
#. ``FORMAT`` is 0 or 1, else ``BAD_FORMAT``.
#. 1 ≤ n, else ``BAD_PAGES``.
#. 1 ≤ ``LAST_TOKENS`` ≤ 16, else ``BAD_TOKENS``.
#. The four addresses are aligned as in the table above, else ``BAD_ALIGN``.
#. Both block tables end at or below 2^40 (``TABLE + 4n`` ≤ 2^40), else
   ``BAD_ADDRESS``. With 64-byte aligned tables this can fail only for
   n ≥ 17.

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
     - [15:0]
     - ``PAGES``: leading pages written in full (see Errors). n for a job
       with status 0
   * - 2
     - [16]
     - ``NONFINITE``: a valid token of a counted page held an infinity or a
       NaN in K or V
   * - 3 to 15
     -
     - zero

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
     - ``BAD_OPCODE``, ``BAD_FORMAT``, ``BAD_PAGES``, ``BAD_TOKENS``,
       ``BAD_ALIGN``, ``BAD_ADDRESS``
   * - 0x08
     - ``ADDRESS_FAULT``: a frame address from a block table ends past 2^40
   * - 0x10 + c
     - Read answered SLVERR, class c
   * - 0x20 + c
     - Read answered DECERR, class c
   * - 0x30 + w
     - Write answered SLVERR, write point w
   * - 0x40 + w
     - Write answered DECERR, write point w

Read classes c: 0 descriptor, 1 source block table, 2 destination block table,
3 K, 4 V. Write points w: 1 K codes, 2 V codes, 3 trailer, 4 completion.
``ERR_INFO.SOURCE`` holds c for a read and w for a write.

Memory layouts
--------------

All multi-byte values are little-endian. BF16 values are 16 bits and FP8
codes 8 bits.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Object
     - Layout
   * - Block tables
     - 32-bit frame numbers, entry i at ``TABLE + 4i``, 16 to a beat. Entry i
       of ``SRC_TABLE`` and of ``DST_TABLE`` belong to page i of the job
   * - Source frame
     - At ``SRC_POOL + 8704 × frame``. K at +0 (4,096 bytes), V at +4,096
       (4,096 bytes). The summary at +8,192 is not read
   * - Source K and V
     - Token-major BF16: token t at +256t, channel c at +2c. Beat g of a
       token holds channels 32g to 32g + 31
   * - Destination frame
     - At ``DST_POOL + 4608 × frame``. K codes at +0 (2,048 bytes), V codes at
       +2,048 (2,048 bytes), trailer at +4,096 (320 bytes). Bytes +4,416 to
       +4,607 are not written
   * - Destination K and V
     - Token-major FP8 codes: token t at +128t, channel c at +c. Beat h of a
       token holds channels 64h to 64h + 63
   * - Trailer beats 0 to 3
     - Beat j: bytes 0 to 31 hold the minimum codes of key channels 32j to
       32j + 31 (channel 32j + i at byte i), bytes 32 to 63 their maximum
       codes (channel 32j + i at byte 32 + i)
   * - Trailer beat 4
     - Bytes 0 to 3 the K scale and bytes 4 to 7 the V scale, each FP32.
       Byte 8 the valid token count of the page (1 to 16). Byte 9 the format
       (0 E4M3, 1 E5M2). Bytes 10 to 63 zero

The frame address products are formed at full width. A source frame is an
address fault when ``SRC_POOL + 8704 × frame + 8191`` ≥ 2^40, and a
destination frame when ``DST_POOL + 4608 × frame + 4415`` ≥ 2^40.

Quantize job
------------

Page i of a job (0 ≤ i < n) has 16 valid tokens, except page n − 1, which has
``LAST_TOKENS``. Tokens at or past the valid count are masked. Each page is
two halves, K and V, and each half is quantized with its own scale.

Reads
~~~~~

The block issues every page read of a job before any page read of a later
job. Block-table beats are read in pairs: the source table beat and the
destination table beat of the same index, on two consecutive AR handshakes,
source first, with no other read between them. At most four pairs are
outstanding. A job's pairs go out in ascending beat order, and the first pair
of a later job can go out before later pairs of an earlier job, so pairs of
different jobs interleave. Descriptors can be read at any time. Within a job
it reads:

* the source and destination block tables as pairs, each pair before the
  page reads of the pages it maps, and never a beat past the one holding
  entry n − 1;
* for each page in ascending order, K and then V, each as eight 8-beat bursts
  in ascending address order. Every page is read whole, masked tokens
  included.

The order of block-table reads against page reads is otherwise not specified.
No byte of a page is read twice. For each failure of a job, the job issues no
block-table pair past the one after the beat that holds entry e, where e is:

* f + 1 for a page f that fails on a block-table beat or an address fault, so
  at most one pair follows a failing block-table beat;
* p + 8 for a failing K or V beat of page p;
* q + 12 for a failing write burst of page q.

Pairs of a failed job that were already issued still return and are discarded.

Writes
~~~~~~

For each page in ascending order the block writes K codes as four 8-beat
bursts, V codes as four 8-beat bursts and then the trailer as one 5-beat
burst, each in ascending address order, nine bursts a page. Masked tokens
are written as code 0x00. The completion record is written after the job's
last write response and after every read of the job has returned.

Scale
~~~~~

For one half, let M be the largest magnitude ``x & 0x7FFF`` over the BF16
values x of the half's valid tokens whose exponent field is neither 0 (zero
or subnormal) nor 255 (infinity or NaN). Zeros, subnormals, infinities, NaNs
and masked tokens are left out. When no value is left, M is 0.

The format has emax = 8 and largest finite value 448 for E4M3, and emax = 15
and 57,344 for E5M2. When M = 0 the scale exponent is s = 0. Otherwise, with
E the exponent field of M and F its fraction field (7 bits):

* s = E − 127 − emax when F ≤ 0x60, and s = E − 127 − emax + 1 when F > 0x60;
* s is then raised to −126 if it is lower.

The half's scale is the FP32 value 2^s, encoded as ``(s + 127) << 23``.

Conversion
~~~~~~~~~~

Each BF16 value x of a half gives one FP8 code in the job's format. With S the
sign bit of x:

* A masked token gives 0x00.
* Exponent field 0 (zero or subnormal) gives zero of sign S (``S << 7``).
* A NaN gives the format's NaN with sign S: ``S << 7 | 0x7F`` for E4M3 and
  ``S << 7 | 0x7E`` for E5M2.
* An infinity gives ``S << 7 | 0x7E`` (±448) for E4M3 and ``S << 7 | 0x7C``
  (infinity) for E5M2.
* Any other x is taken as the exact value x × 2^−s and rounded once to the
  format, to nearest with ties to even, with the format's subnormals (E4M3:
  exponent bias 7, smallest normal 2^−6, subnormal step 2^−9; E5M2: bias 15,
  smallest normal 2^−14, subnormal step 2^−16). A result that rounds to zero
  is zero of sign S. By the choice of s no such value exceeds the largest
  finite value, so no overflow rule is needed.

An infinity or NaN in a valid token of K or V marks the page as non-finite.
The record's ``NONFINITE`` is set when a counted page (one of the leading
``PAGES`` pages) is non-finite.

Key summary
~~~~~~~~~~~

For each key channel c, the trailer holds the minimum and the maximum of the
K codes of channel c over the page's valid tokens, compared by the values the
codes stand for. NaN codes are left out, −0 is below +0, and in E5M2 the
infinity codes take part as ±infinity. A channel whose valid tokens all gave
NaN codes has the format's NaN with sign 0 (0x7F for E4M3, 0x7E for E5M2) as
both its minimum and its maximum.

Errors
------

Read errors
~~~~~~~~~~~

A page fails when any of these holds, and the job fails at the lowest failing
page f:

* a beat of its K or V answered SLVERR or DECERR;
* the block-table beat that holds its entry, in either table, answered SLVERR
  or DECERR;
* its source or destination frame is an address fault.

The status is that of the first rule that holds for page f in this order:
source block table, destination block table, source address fault,
destination address fault, K, V. For a block-table or page read, the status
is ``0x20 + c`` when any failing beat of that read, or of that half for K and
V, answered DECERR, and ``0x10 + c`` otherwise.

The block stops issuing page reads for the job once it sees the error, lets
the reads already issued return, and closes the job. After a failing K or V
beat, at most one more half of the job begins (its first burst presented),
by the fourth edge after the beat, not counting edges at which AR presents a
descriptor or block-table read. A half that has begun is read whole.

Pages 0 to f − 1 are written in full. Of page f, only the K codes can have
been written, and only when the failing rule is V. No V code or trailer of
page f and nothing of a later page is written. The record reports
``PAGES`` = f.

Write errors
~~~~~~~~~~~~

A write burst of page p that answers SLVERR or DECERR ends the job with
``0x30 + w`` or ``0x40 + w``, taken from the first failing burst of page p in
write order (K, V, trailer). The block stops reading for the job, writes
nothing more of it, and lets the bursts already sent complete. No burst of
the job's frames is presented on AW after the second edge after its first
failing response. ``PAGES`` is the number of leading pages whose nine bursts
were all answered OKAY. The contents of the destination frames from the
failing page on are undefined.

When a job has both a read failure at page f and a write failure at page p,
the status and ``PAGES`` come from the lower of f and p, and from the read
failure when f = p.

Every failing R beat and B response is passed to the error capture registers,
with the tag of the job that issued the read or write in ``ERR_INFO.JOB`` and
the address of its burst in ``ERR_ADDR``. The registers keep the first failure
that reaches them until ``ERR_INFO`` is written. A failing B response reaches
them at the first edge after its handshake, a failing descriptor, K or V beat
at the second and a failing block-table beat at the third, so a later failure
can be kept in place of an earlier one. Other jobs in flight are not affected.

Fatal errors
~~~~~~~~~~~~

A descriptor read error and a completion write error are fatal. The block
stops fetching new descriptors. A descriptor read presented after the failing
beat or response, which can happen up to the seventh edge after it, is
discarded and read again after the block is re-enabled. After a descriptor
read error, every descriptor ahead of the failed one in ring order is taken
into the job table as usual (its beat has already returned OKAY, since beats
on ID 64 return in order), and the beats of the failed descriptor and of every
later one are discarded, so ``DESC_HEAD`` ends at the failed descriptor. After
a completion write error, prefetched descriptors that were not yet taken into
the job table are discarded, and ``DESC_HEAD`` is the first descriptor not
taken. Jobs in the job table run to completion and write their records. When
none is left, ``CTRL.ENABLE`` clears, ``STATUS.HALTED`` and
``IRQ_STATUS.FATAL`` set, and ``FATAL_INFO`` names the failing descriptor or
completion slot. A failed completion slot is counted in ``COMP_TAIL`` like a
written one, but raises neither ``DONE`` nor ``ERROR``. ``FATAL_INFO`` keeps
the first failure of a halt, and the halt completes only when every record has
been answered and no descriptor read is outstanding either, so no beat of an
earlier fetch can arrive after software re-enables the block. Software clears
``FATAL`` and writes ``ENABLE`` = 1, and fetching resumes at ``DESC_HEAD``. A
write of ``ENABLE`` = 1 while a halt drains sets the bit but does not restart
fetching, and the end of the drain clears it.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - ``DESC_TAIL`` write while a fetch is under way
     - The new tail is used from the next cycle. Descriptors up to the new
       tail are fetched in ring order
   * - Completion ring full
     - Dispatch waits for ``COMP_HEAD`` to move. Nothing is overwritten
   * - A destination frame that overlaps a source frame of the same or a
       later job in flight
     - The block keeps no order between its writes and its reads. The codes
       read from the overlapped bytes, and so the codes and trailers written
       from them, are undefined. Every job still completes with a record
   * - Two pages of one job, or of two jobs, on the same destination frame
     - Written in page and job order, so the later page's bursts land last
   * - A destination frame that overlaps a descriptor, block table or
       completion slot in use
     - Undefined contents of the overlapped bytes. Software must not do this
   * - Descriptor read error with later descriptor reads outstanding
     - Descriptors ahead of the failed one run. The failed one and every
       later one are discarded as their beats return, then read again after
       software clears the halt and re-enables, so every posted descriptor
       completes exactly once
   * - A job ends while later jobs wait for a tag
     - The waiting job takes the freed tag in a later cycle, while the
       ended job's record may still wait for its AW and its write response.
       The record's ``DONE`` and ``ERROR`` causes follow its response
   * - A block-table error or address fault with pairs of the job in flight
     - Those pairs return and are discarded. No later job takes their beats,
       whatever tag it has
   * - Cause set against a write-one-to-clear
     - The cause stays set
   * - New failure against a write of ``ERR_INFO``
     - The new failure stays captured
   * - Failures that reach the error capture at one edge
     - A descriptor read is kept over a block-table read, a block-table read
       over a K or V read, and a K or V read over a write

Power
-----

Every unit except the front end runs on its own gated clock. The clocks run
while a descriptor is posted (with ``ENABLE`` set), being fetched or held, a
job is in flight, or any read, W beat or B response is outstanding, and stop
otherwise. They also run while the block is in reset, up to the second rising
edge of ``clk`` after ``rst_n`` rises, so that every unit's flops reset. All
unit clocks start and stop together. They tick from the second edge after the
register write that posts a descriptor or sets ``ENABLE`` with one posted, and
no later than the third edge after the last R beat or B response they stop.
Writes that post nothing do not wake the block. No flop outside the front end
is enabled while the block is idle, and every SRAM chip enable is low. An SRAM
is enabled only on a cycle that reads or writes it.

Shrike-TOPP interface specification
===================================

Shrike-TOPP is a top-p (nucleus) sampler. Software places 64-byte job
descriptors on a ring in memory and writes a doorbell register. For each job
the block reads one row of V FP32 logits (1 ≤ V ≤ 262,144) and returns one
token, drawn by top-p sampling at the job's temperature, or the argmax for a
greedy job. Each job ends with a 64-byte completion record on a second ring
and, if asked, an interrupt.

A row does not fit on chip, so the block reads it up to four times, once per
pass, at one 16-logit beat a cycle. This document gives what is visible at
the ports, in the registers and in memory, and the arithmetic to the bit. The
block runs on one clock (``clk``, 400 MHz target) with one active-low reset.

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
``axprot`` is 0. The block writes nothing but completion records: one-beat
bursts on ID 0 with all strobes set, each W beat sent no earlier than its
AW.

Read IDs:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``arid``
     - Reads
   * - 0
     - Logits, bursts of 1 to 8 beats, up to 64 outstanding
   * - 1
     - Descriptors, one beat each, up to four outstanding

Reads on one ID return in issue order. The block accepts R beats of the two
IDs interleaved. It reserves room for every logits beat before it issues the
read, so ``rready`` never waits on the block's own consumers. ``rready`` and
``bready`` are low from reset until the unit clocks first run after it (see
Power) and high from then on, also while the clocks are stopped.

Reset
~~~~~

``rst_n`` asserts asynchronously and is released inside the block through a
two-flop synchronizer. It is the reset of the AXI and APB interfaces too, so
the memory system must be reset with the block: transactions outstanding at
reset are abandoned, and a response that arrives for them afterwards is a
protocol violation. From the assertion of ``rst_n``, ``arvalid``, ``awvalid``,
``wvalid``, ``rready``, ``bready``, ``pready``, ``pslverr`` and ``irq`` are
low at every rising edge of ``clk`` up to the third after ``rst_n`` rises. An
APB access started before then is held with ``pready`` low and completes at
the fourth. After reset every register has its reset value, no job is in
flight and the unit clocks are stopped. Nothing held in the histogram register
files before a reset affects a later job.

Registers
---------

The register map is that of the attention engine and the quantizer. Registers
are 32 bits wide at 4-byte offsets. Accesses complete with no wait states. A
write must have all four ``pstrb`` bits set. A write to any register with any
other strobe pattern changes nothing and answers ``pslverr``. An access to an
offset not listed answers ``pslverr`` and reads zero. A write with all strobes
set to a read-only register is ignored and answers OKAY. ``pprot`` is ignored.
Reserved bits read zero and ignore writes. Every register resets to zero
except ``ID``, ``VERSION`` and ``STATUS.ASLEEP``, so both rings are off until
software programs them.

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
     - 0x5348_5450
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0000_0009 (0.9, major in [31:16], minor in [15:0])
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ``ENABLE``: fetch descriptors. After a write that clears it, at
       most two descriptor reads are still presented, all by the fourth edge
       after the write when there is no AR backpressure. Those descriptors,
       like every one already fetched, are taken and run while it is clear.
       Cleared by the block on a fatal halt. [1] ``CLEAR_COUNTERS``: write 1
       to zero the performance counters, reads 0
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ``BUSY``: a job in flight, a record not yet answered, or a
       descriptor fetched or being fetched. With ``ENABLE`` set and no halt
       under way, a posted descriptor counts from the third edge after the
       write that posts it or sets ``ENABLE``.
       [1] ``HALTED``: fatal halt, cleared by writing ``ENABLE`` = 1.
       [2] ``ASLEEP``: unit clocks stopped. [7:4] ``IN_FLIGHT``: jobs in flight,
       0 to 4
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
       the job whose logits read or completion record failed, 0 for a
       descriptor read), [11:8] ``SOURCE``: 0 descriptor, 1 logits,
       4 completion. Any write clears ``VALID`` so that the next failure is
       recorded. The other fields keep their values until then
   * - 0x05C
     - ``FATAL_INFO``
     - RO
     - [15:0] ring index of the descriptor or completion slot that failed,
       [16] 0 for a descriptor read, 1 for a completion write
   * - 0x060
     - ``PERF_PASSES``
     - RO
     - Sum of ``PASS`` over the completion records, added at the edge at
       which the record's AW is first presented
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
wins over a count in the same cycle. ``PERF_READ_BEATS`` counts an R beat in
the cycle after its handshake, so a beat accepted in the cycle of a clear is
counted after it.

A read returns the register values of the cycle before ``pready`` rises,
which is its setup phase, so it sees every change made at the edge that
starts that cycle or earlier. A record's B handshake updates ``COMP_TAIL`` and
``IRQ_STATUS.DONE`` or ``ERROR`` at the edge of the handshake. A failure
reaches the error capture registers at the edge of a failing B handshake, at
the second edge after the R handshake of a failing descriptor beat and at the
third after that of a failing logits beat. ``STATUS.ASLEEP`` sets at the last
edge at which the unit clocks tick before they stop, and clears at the edge
before they tick again.

``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``. A cause set in the same cycle
as a write-one-to-clear of that bit stays set.

Rings
-----

Both rings are arrays of 64-byte entries at ``BASE + 64 × index``. The
descriptor ring is empty when ``DESC_HEAD`` equals ``DESC_TAIL``. Software
posts a descriptor by writing it to memory and then writing the new tail, and
must leave one entry free, so at most ``DESC_SIZE`` − 1 descriptors are
posted. The block holds up to four jobs in flight in its job table, each with
a tag from 0 to 3, and prefetches up to four descriptors past them, counting
descriptor reads still outstanding. Tags are given in turn: the first job
taken into the job table after reset gets tag 0, the next tag 1, and so on
modulo 4. A job that fails validation takes a tag like any other, and a
descriptor discarded at a halt takes none. ``DESC_HEAD`` advances when a
descriptor is taken into the job table, so an entry before ``DESC_HEAD`` can
be reused.

The block writes completion records at ``COMP_TAIL`` in job order. It reserves
a completion slot for every job when the job enters the job table and never
holds more than ``COMP_SIZE`` − 1 unread records plus reserved slots,
counting from ``COMP_HEAD``. When no slot is free, dispatch waits and nothing
is overwritten. A job's record is issued once the job has its result and
every read of the job has returned. Its tag is free again once its record's
AW has been presented, so a later job can take the tag before the record's
write response returns. ``IN_FLIGHT`` counts jobs from their entry into the
job table until their record's AW is presented.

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
     - ``OPCODE``: 1 top-p sample, 2 greedy
   * - 0
     - [9]
     - ``IRQ``: set ``IRQ_STATUS.DONE`` when the record is written
   * - 1
     - [31:0]
     - ``COOKIE``, echoed in the completion record
   * - 2, 3
     - [31:0], [7:0]
     - ``ROW``: address of logit 0, 64-byte aligned
   * - 4
     - [18:0]
     - ``LENGTH``: V, the number of logits, 1 to 262,144
   * - 5
     - [31:0]
     - ``SCALE``: c = log2(e) / T as FP32, a positive normal value
   * - 6
     - [16:0]
     - ``TOP_P``: p in Q1.16, 1 to 65,536 (1.0)
   * - 7
     - [31:0]
     - ``DRAW``: u, the job's uniform draw

A greedy job ignores ``SCALE``, ``TOP_P`` and ``DRAW``.

Validation
~~~~~~~~~~

A descriptor is checked when it enters the job table. The first rule that
fails gives the status, and the job then issues no memory traffic. Its record
is still written in job order, with ``PASS`` = 0 and zero results.

#. ``OPCODE`` is 1 or 2, else ``BAD_OPCODE``.
#. 1 ≤ V ≤ 262,144, else ``BAD_LENGTH``.
#. ``ROW`` is 64-byte aligned, else ``BAD_ALIGN``.
#. The row ends at or below 2^40 (``ROW + 4V`` ≤ 2^40), else
   ``BAD_ADDRESS``.
#. For a top-p job only: ``SCALE`` has sign 0 and an exponent field from 1 to
   254, else ``BAD_SCALE``. Zeros, subnormals, negative values, infinities
   and NaNs fail.
#. For a top-p job only: 1 ≤ ``TOP_P`` ≤ 65,536, else ``BAD_TOP_P``.

Completion record
~~~~~~~~~~~~~~~~~

One 64-byte beat at ``COMP_BASE + 64 × index``.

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
     - [14:12]
     - ``PASS``: the last pass the job ran, 1 to 4, or the pass in which it
       failed. 0 for a job that failed validation
   * - 1
     - [15]
     - ``SKIPPED``: pass 3 was skipped
   * - 1
     - [31:16]
     - ``DESC_INDEX``: ring index of the descriptor
   * - 2
     - [17:0]
     - ``TOKEN``: the sampled token, or the argmax for a greedy job
   * - 3
     - [17:0]
     - ``ARGMAX``
   * - 4
     - [31:0]
     - ``MAX``: m as FP32
   * - 5
     - [18:0]
     - ``NUCLEUS``: tokens in the nucleus, 0 for a greedy job
   * - 6 to 15
     -
     - zero

Bits not listed are zero. ``TOKEN``, ``ARGMAX``, ``MAX`` and ``NUCLEUS`` are
zero when ``STATUS`` is nonzero, while ``PASS`` and ``SKIPPED`` keep their
meaning.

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
     - ``BAD_OPCODE``, ``BAD_LENGTH``, ``BAD_SCALE``, ``BAD_TOP_P``,
       ``BAD_ALIGN``, ``BAD_ADDRESS``
   * - 0x09
     - ``NONFINITE``: a NaN or +inf logit in pass 1
   * - 0x0A
     - ``NO_FINITE``: no finite logit in the row
   * - 0x0B
     - ``CHANGED``: the logits changed during the job
   * - 0x11
     - ``READ_SLVERR``: a logits beat answered SLVERR
   * - 0x21
     - ``READ_DECERR``: a logits beat answered DECERR

Row
---

Logit i of a row is the FP32 value at ``ROW + 4i``, little-endian. Beat b of
the row (at ``ROW + 64b``) holds logits 16b to 16b + 15, logit 16b + j in bytes
4j to 4j + 3. The row has ceil(V / 16) beats. When V is not a multiple of 16
the last beat holds V mod 16 valid logits, and the rest of that beat is read
and ignored.

Sampling
--------

Every sum below is an exact integer sum, so no order of addition is fixed.

Logits
~~~~~~

A logit with exponent field 0 (zero or subnormal) is taken as zero of its
sign, and +0 and −0 compare equal. −inf marks a token that can never be
drawn. A NaN or +inf is an error in pass 1 and a change in a later pass.

Pass 1: maximum
~~~~~~~~~~~~~~~

The argmax is the lowest index holding the largest finite logit, compared
after the flush. m is the logit at the argmax after the flush, so a maximum
of −0 at index 0 and +0 at index 3 gives m = −0 (0x8000_0000), and a largest
logit that is a positive subnormal gives m = +0. A greedy job ends here and
returns the argmax as its token.

Keys and weights
~~~~~~~~~~~~~~~~

In passes 2 to 4, every finite logit l gives, in FP32 with round to nearest
even and subnormal inputs and results taken as zero of their sign:

* d = l − m, by the engine's FP32 adder rule;
* x = d × c, by the engine's FP32 multiplier rule.

A token is keyed when its logit is finite, x is not positive and −x < 32
(a positive x comes only from a logit above m, which is a change). A −inf logit, and a
logit whose x is −inf or has −x ≥ 32, is excluded and has no key. The key of a
keyed token is k = floor(−x × 512), from 0 to 16,383. Its coarse bin is
k[13:7] and its fine bin k[6:0].

The weight of key k = 512n + f (0 ≤ f < 512) is w(k) = floor(R[f] / 2^n),
with R[f] = round(2^(31 − f/512)), so w(0) = 2^31. R is a constant table of
512 entries of 32 bits. Keys from 15,873 up have weight 0, so such a token
adds nothing to Z or S, and it is in the nucleus only when its key is at most
k*.

Nucleus and sample
~~~~~~~~~~~~~~~~~~

Z is the sum of the weights of all keyed tokens. The target is
T = ceil(p × Z / 2^16). k* is the smallest key K at which the weights of all
keyed tokens with key ≤ K add up to at least T. The nucleus is every keyed
token with key ≤ k*, so a group of equal keys at the boundary is taken whole.
S is the sum of the nucleus weights, and ``NUCLEUS`` their count.

r = floor(u × S / 2^32), so 0 ≤ r < S. The sampled token is the first nucleus
token in index order at which the running sum of nucleus weights, taken in
index order, exceeds r.

Passes
------

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Pass
     - Reads
     - Result
   * - 1
     - the row
     - argmax, m
   * - 2
     - the row
     - Z, T, the coarse bin b1 of k*, the weight and count of keyed tokens
       below bin b1, the count of bin b1
   * - 3
     - the row
     - k*, S, ``NUCLEUS``, from the tokens of bin b1
   * - 4
     - the row up to the sampled token
     - the sampled token

A greedy job runs pass 1 only. A top-p job skips pass 3 when bin b1 holds one
token: k* is then taken as the last key of b1, which gives the same nucleus,
and ``SKIPPED`` is set. The reads already issued for pass 3 are then used as
pass 4. Pass 4 ends at the beat that holds the sampled token, and the rest of
the row is discarded or not read.

Reads
~~~~~

The block reads each pass of a job as a sweep over the whole row in ascending
address order, in bursts that end at every 512-byte boundary and at the row's
end, so every burst but the first and last of a sweep has 8 beats. It issues
the sweeps of a job in pass order, then those of the next job, and can issue
a sweep before the result of the previous pass is known. A sweep can stop
early: once a job has failed or its token is found, no further burst of the
job is issued, and bursts already issued return and are discarded. After a
skip the pass-4 sweep is not issued, or is stopped and discarded if it has
begun. The number of beats read is therefore not fixed, but no beat is read
that is not part of a sweep of the job, and every sweep reads each beat at
most once.

Errors
------

Validation failures are given above. Every other failure ends the job with a
status, and the rest of the job is discarded.

The beats of a job are judged one at a time in stream order: the beats of
pass 1 in row order, then pass 2, and so on, with the end-of-pass checks
after the pass's last beat. A beat is judged only when its pass is used:
beats of pass 4 after the one holding the sampled token, beats of the
discarded pass-4 sweep after a skip, and every beat after a failure are never
judged. The first beat or check at which one of these rules holds ends the
job, with the first rule that holds there and ``PASS`` the pass of the beat
or check. The rules apply to greedy jobs too:

#. A beat answered SLVERR or DECERR gives ``READ_SLVERR`` or
   ``READ_DECERR``. The beat's data is not used.
#. In pass 1, a beat with a NaN or +inf in a valid lane gives ``NONFINITE``.
#. At the end of pass 1, a row with no finite logit gives ``NO_FINITE``.
#. In passes 2 to 4, a beat with a valid lane holding a NaN, +inf, or a
   finite logit above m (after the flush) gives ``CHANGED``. In pass 4 every
   lane of the beat that holds the sampled token is checked.
#. At the end of pass 2, Z = 0 gives ``CHANGED``.
#. At the end of pass 3, a fine scan that does not reach T gives ``CHANGED``.
#. At the end of pass 4, a row in which no token was sampled gives
   ``CHANGED``.

With logits that do not change, rules 4 to 7 never hold. With changed
logits the job can also end with status 0 and a token drawn from a mix of
the old and new values. No case hangs the block.

Every read error on a logits beat that the block accepts is recorded in the
error capture registers if they hold no earlier error, with the job's tag in
``ERR_INFO.JOB``, ``SOURCE`` = 1 and the address of the failing burst in
``ERR_ADDR``. A failing beat that is never judged may or may not be captured,
since whether its burst is issued depends on timing. Other jobs in flight are
not affected.

Fatal errors
~~~~~~~~~~~~

A descriptor read error and a completion write error are fatal, and the block
stops fetching new descriptors. At most two descriptor reads are still
presented after the handshake of the failing beat or B response. Without AR
backpressure they are presented by the fifth edge after a failing descriptor
beat and by the fourth after a failing B response. Their beats are discarded,
and those descriptors are read again after recovery. After a descriptor read
error, every descriptor ahead of the failed one in ring order is taken into
the job table as usual, and the beats of the failed descriptor and of every
later one are discarded, so ``DESC_HEAD`` ends at the failed descriptor. After
a completion write error, prefetched descriptors that were not yet taken into
the job table are discarded, and ``DESC_HEAD`` is the first descriptor not
taken. Jobs in the job table run to completion and write their records. When
none is left, every record has been answered and no descriptor read is
outstanding, ``CTRL.ENABLE`` clears, ``STATUS.HALTED`` and
``IRQ_STATUS.FATAL`` set, and ``FATAL_INFO`` names the failing descriptor or
completion slot. A failed completion slot is counted in ``COMP_TAIL`` like a
written one, but raises neither ``DONE`` nor ``ERROR``. ``FATAL_INFO`` keeps
the first failure of a halt. Software clears ``FATAL`` and writes ``ENABLE`` =
1, and fetching resumes at ``DESC_HEAD``. A write of ``ENABLE`` = 1 while a
halt drains sets the bit but does not restart fetching, and the end of the
drain clears it.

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
   * - A completion slot that overlaps a row in flight
     - The block keeps no order between its record writes and its logits
       reads. The job reading the overlapped bytes sees old or new values
       beat by beat, so its token is undefined and its status can be
       ``CHANGED``, but it completes with a record, and no completion is lost
   * - A descriptor or completion slot in use that overlaps another
     - Undefined contents. Software must not do this
   * - A failure while a later pass waits for this pass's result
     - The waiting beats of the job are discarded without waiting, and the
       next job runs
   * - A skip after the pass-4 sweep has begun
     - The sweep's bursts already issued return and are discarded, and no
       further burst of it is issued. The pass-3 reads are used as pass 4
   * - A read error on a beat past the sampled token, or of a discarded
       sweep
     - The job's status is not affected
   * - A job ends while later jobs wait for a tag
     - The waiting job takes the freed tag in a later cycle, while the
       ended job's record may still wait for its AW handshake and its write
       response
   * - Cause set against a write-one-to-clear
     - The cause stays set
   * - New failure against a write of ``ERR_INFO``
     - The new failure stays captured
   * - Failures that reach the error capture at one edge
     - A descriptor read is kept over a logits read, and a logits read over a
       completion write

Power
-----

Every unit except the front end runs on its own gated clock. The clocks run
while a descriptor is posted (with ``ENABLE`` set), being fetched or held, a
job is in flight, or any read, W beat or B response is outstanding, and stop
otherwise. They also tick at every edge while ``rst_n`` is low and at the
first two after it rises, so that every unit's flops reset. All unit clocks
start and stop together. They tick from the second edge after the register
write that posts a descriptor or sets ``ENABLE`` with one posted, and no later
than the third edge after the last R beat or B response they stop. Writes that
post nothing do not wake the block.
No flop outside the front end is enabled while the block is idle, and every
SRAM and register-file enable is low. A histogram register file is enabled
only on a cycle that updates or scans it, and never in pass 1 or pass 4. A
level's clear touches only the valid bits in flops. The lanes' operand registers load only with a valid beat of a pass
that uses them: the compare path in pass 1, the subtract and multiply path in
passes 2 to 4.

Quantizer front end
===================

The front end (``shr_kvq_frontend``) is the quantizer's only unit on the
free-running clock. It holds the APB registers, fetches descriptors through the
reader, validates them, keeps the job table, dispatches jobs to the reader,
writes the completion records through the writer, drives the interrupt,
captures errors, counts, and decides when the four other units get their
clocks. The register map and the ring, descriptor and record layouts are those
of the interface specification.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Module
     - Contains
   * - ``shr_kvq_frontend``
     - Descriptor credit and buffer, job table, dispatch, completion records,
       error event selection, counters
   * - ``shr_halt_control`` (common)
     - ``CTRL.ENABLE``, halt states and ``FATAL_INFO``
   * - ``shr_job_pointers`` (common)
     - Take, dispatch, record and answer pointers and their counts
   * - ``shr_ring_regs`` (common)
     - Register decode, read data, access errors and write strobes, with the
       ``ID`` value as a parameter
   * - ``shr_ring_regs_pkg`` (common)
     - Register offsets, ring types, register view and write strobes
   * - ``shr_kvq_frontend_check``
     - Two-stage descriptor decode and validation
   * - ``shr_kvq_frontend_pkg``
     - ``ID`` value, descriptor, job-record and result types, halt states

The register decode is shared with the engine, because the two register maps
differ only in the ``ID`` value and in what the four counters at 0x060 to
0x06C count. The counters reach it as an array in the register view, in
address order (``PERF_PAGES``, ``PERF_READ_BEATS``, ``PERF_WRITE_BEATS``,
``PERF_JOBS``).

Most of the register logic is shared with the engine's front end through
common modules: ``shr_apb_access`` (APB phases and registered responses),
``shr_desc_ring`` (descriptor ring registers and the fetch and arrival
pointers), ``shr_comp_ring`` (completion ring registers, slot reservation and
the record pointer), ``shr_comp_record`` (record layout), ``shr_irq_regs``,
``shr_err_capture``, ``shr_clock_enable``, ``shr_halt_control`` and
``shr_job_pointers``. The engine's front end uses the last two with its tags
held to the record's answer and its own drain condition.

APB port
--------

The response is prepared one cycle ahead. In every cycle where ``psel`` is high
and no transfer completes, the read data, ``pslverr`` and the write decision
are registered, and ``pready`` rises in the next cycle, so a normal access has
no wait state. An access started during reset is answered from the first
cycle out of reset. Writes take effect at the end of the access phase. The
write's target offset and ``pwdata`` are registered with the write decision
in the setup phase, so no path runs from the APB inputs into the written
registers.

A write with a partial ``pstrb`` answers ``pslverr`` on every mapped offset,
read-only registers included. Ring bases and sizes written while ``ENABLE`` or
``BUSY`` is set, and ring sizes below two, also answer ``pslverr`` and change
nothing.

Descriptor fetch and validation
-------------------------------

A fetch pointer runs ahead of ``DESC_HEAD``. A descriptor read
(``fe_reader_desc_valid``, address ``DESC_BASE + 64 × index``) is requested
when ``ENABLE`` is set, no halt is under way, the fetch pointer differs from
``DESC_TAIL``, the unit clocks have run for two cycles, and the credit has
room. Up to eight reads can be outstanding on ID 64, one a cycle. The credit
(``desc_used``) counts every descriptor from its request until it is taken or
dropped, against eight entries (``DESC_BUFFER``), so every read has a buffer
entry reserved before it issues, a beat always has room and the page buffer's
``buffer_fe_desc_valid`` needs no ready.

Each beat goes through two stages. The first registers the fields. The second
evaluates the six rules in the specified order, with both table ends formed as
41-bit sums so that an end at exactly 2^40 passes, and pushes the descriptor
with its ring index and status into an eight-entry buffer.

Job table and dispatch
----------------------

The descriptor at the head of the buffer is taken into the job table when
fewer than eight tags are held, a completion slot is free, and either no halt
is under way or a descriptor error halt is draining (see below). The take gives the next tag in turn, stores the job for dispatch and the
record fields (opcode, ``IRQ`` flag, cookie, ring index), advances
``DESC_HEAD`` and reserves a completion slot. ``CTRL.ENABLE`` gates the fetch
only, so descriptors already fetched are taken after ``ENABLE`` is cleared.

Four tag pointers follow each other: take, dispatch, record and retirement.
Every job is dispatched to the reader in tag order, a job that failed
validation included, with its status in ``kvq_job_t``. A job is marked done by
the writer's ``writer_fe_done`` report. Its record then takes the status,
``PAGES`` and ``NONFINITE`` of that report, except for a job that failed
validation, which keeps its own status with zero pages.

The record of the oldest done job is issued to the writer as one
``completion_t`` and its tag is free from the next cycle. ``IN_FLIGHT`` counts
the tags held. The record carries a ``comp_tag_t`` (tag, ``IRQ`` flag and a
failed flag for a status other than OK), which the writer returns with the
record's B on ``writer_fe_comp_b_tag``. Up to five records can be issued and
not answered (the record register, the writer's holding register and three
with B outstanding). The B response advances ``COMP_TAIL`` and, when it is
OKAY, sets ``DONE`` and ``ERROR`` from the returned flags and counts
``PERF_JOBS``, so a reused tag does not change the outcome of an earlier
record.

Completion slots are reserved with a flop that holds the slot past the next
reservation, so the ring wrap is not on the take path. A take is allowed while
that slot differs from ``COMP_HEAD``, which keeps at most ``COMP_SIZE`` − 1
records unread or reserved.

Interrupt, errors and counters
------------------------------

``DONE`` and ``ERROR`` set on a record's OKAY response from the flags returned
with it, and ``FATAL`` when a halt completes. ``irq`` is registered from the next values of
``IRQ_STATUS`` and ``IRQ_ENABLE``, so it follows them in the same cycle.

The capture register takes one error event a cycle. A failing descriptor beat
is registered with its ring index and its address is formed a cycle later.
When events meet in one cycle the descriptor read wins, then the reader, the
page buffer and the writer, and the others are dropped as later failures
would be. ``ERR_INFO.JOB`` reads 0 for a descriptor read. The writer's event
for a failed record write carries the record's returned tag.

``PERF_PAGES`` adds the record's ``PAGES`` when the record is issued.
``PERF_READ_BEATS`` and ``PERF_WRITE_BEATS`` count the pulses of
``buffer_fe_read_beat`` and ``writer_fe_write_beat``. A clear wins over a
count in the same cycle.

Fatal halt
----------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Behaviour
   * - ``RUN``
     - A descriptor beat answered SLVERR or DECERR, or a record's B response
       other than OKAY, records ``FATAL_INFO`` and moves to ``DRAIN``. A record
       error flushes the check stages and the descriptor buffer in the same
       cycle. A descriptor error keeps them, because they hold only
       descriptors ahead of the failed one
   * - ``DRAIN``
     - No fetch. After a descriptor error the descriptors in the check stages
       and the buffer are still taken, so ``DESC_HEAD`` ends at the failed
       descriptor. A record error in the drain flushes them and stops the
       take. Jobs in the table are dispatched, finish and write their records.
       The failed beat and every later descriptor beat are dropped. When no
       tag is held, every record issued is answered and the credit is zero
       (no read outstanding, nothing in the check stages or the buffer),
       ``ENABLE`` clears, ``FATAL`` sets and the fetch pointer returns to
       ``DESC_HEAD``
   * - ``STOPPED``
     - ``STATUS.HALTED`` reads 1. A write of ``ENABLE`` = 1 returns to ``RUN``

A completion error takes the failing slot, ``COMP_TAIL`` before it advances,
and wins over a descriptor error in the same cycle. Later failures of the same
halt leave ``FATAL_INFO`` alone. Because the halt waits for every ID 64 read,
a write of ``ENABLE`` = 1 before the last beat returns is absorbed by the
drain, and a re-enable after it starts from an empty credit, so no stale beat
meets a new read.

Unit clocks
-----------

The four enables are one registered signal, high in the cycle after any of:

* ``ENABLE`` set, no halt under way and ``DESC_HEAD`` different from
  ``DESC_TAIL``
* a descriptor request pending, a read under way, or a descriptor in the check
  stages or the buffer
* a tag held or a record not yet answered
* any of the four unit idle flags low

The enables rise one edge after a doorbell or ``ENABLE`` write, so the unit
clocks tick from the second edge after it. After the last B response of a
record the job count and the writer's idle flag change one edge later, and the
enables fall on the next edge, so the third edge after the response does not
reach the units. This holds only while the writer reports the B and its idle
flag from flops set on the edge of the response. A descriptor beat reaches the
front end in the cycle after its R handshake and leaves the credit on the next
edge, which gives the same bound after the last R beat of a descriptor error
halt. The reader's and the page buffer's idle flags rise on that same edge.
While reset is held the
enables are forced high, so that the gated units are clocked in reset.
``STATUS.ASLEEP`` reads 1 when the enables are low.

Timing
------

``make synth-kvq-unit-frontend`` synthesizes the front end alone at the slow
corner with the engine's constraints in unit mode. It meets 2,500 ps with
252 ps of slack on the netlist and 15 ps in the layout estimate. The worst
path between registers runs from the record pointer through the job result
mux into the ``PERF_PAGES`` adder, because the record's ``PAGES`` is added in
the cycle that it is issued.

Checker
-------

``shr_kvq_frontend_checker`` is bound into every instance of the front end. It
asserts:

* reset: no APB response, ``irq`` or valid output, and all unit enables high
* APB: setup before access, a stable access, no wait state, ``pslverr`` only
  with ``pready``
* stable payloads under valid on the descriptor request, the dispatch and the
  completion record, and 64-byte aligned request and record addresses
* the descriptor credit equals the reads under way, the check stages and the
  buffer, and never exceeds eight, and at most eight reads are outstanding
* no descriptor beat reaches the check stages after a failed one until the
  halt ends, and a descriptor error halt ends with ``DESC_HEAD`` on the failed
  descriptor
* the halt completes only with no tag held, every record answered and the
  credit zero, and ``FATAL`` rises only then
* the job count stays within eight, with the undispatched and unwritten counts
  below it, and a take only with room, in the run state or a descriptor error
  drain
* a tag is held from its take to its record's issue and not given again
  before, and record tags come back with the B responses in the order sent
* tags given in turn, dispatch and retirement in take order, records in take
  order with the descriptor's cookie, opcode and index, an invalid job's
  record with its status and zero pages, and record words 3 to 15 zero
* a completion B only for a record already sent, and unread plus reserved
  slots below ``COMP_SIZE``
* a record's write error event carries the record's own tag
* ``irq`` equal to ``IRQ_STATUS & IRQ_ENABLE``, and ``DONE`` or ``ERROR`` set
  only after a record's B
* the four enables equal, nothing outstanding and every unit idle while they
  are low, a descriptor request only after two enabled cycles, and the enables
  low one edge after the block has nothing left
* the first error kept, an event taken into an empty or cleared capture, and a
  clear that drops ``VALID``

Sampler front end
=================

The front end (``shr_topp_frontend``) is the sampler's only unit on the
free-running clock. It holds the APB registers, fetches descriptors through the
reader, validates them, keeps the job table, dispatches jobs, writes the
completion records on the AW, W and B channels, drives the interrupt, captures
errors, counts, and decides when the five other units get their clocks. The
register map and the ring, descriptor and record layouts are those of the
interface specification.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Module
     - Contains
   * - ``shr_topp_frontend``
     - Descriptor credit and buffer, job table, dispatch, record assembly,
       counters, clock enables
   * - ``shr_topp_frontend_check``
     - Two-stage descriptor decode and validation
   * - ``shr_topp_frontend_write``
     - AW and W registers of one record, ``bready`` and the tracker of records
       waiting for their B
   * - ``shr_topp_frontend_errors``
     - Registered read errors, their addresses, the choice between error
       sources and the capture register
   * - ``shr_topp_frontend_pkg``
     - ``ID`` and ``VERSION`` values, descriptor, job-record, record-tag and
       error-capture types
   * - ``shr_ring_regs``, ``shr_halt_control``, ``shr_job_pointers`` (common)
     - Register decode with the ``ID`` and ``VERSION`` values as parameters,
       ``CTRL.ENABLE`` with the halt states, and the four tag pointers
   * - ``shr_desc_ring``, ``shr_comp_ring``, ``shr_comp_record``,
       ``shr_irq_regs``, ``shr_err_capture``, ``shr_clock_enable`` (common)
     - Ring registers and pointers, record layout, interrupt, first-failure
       capture and the registered wake

The register logic is the engine's and the quantizer's. The four counters
reach the common decode in address order (``PERF_PASSES``,
``PERF_READ_BEATS``, ``PERF_WRITE_BEATS``, ``PERF_JOBS``), and ``ERR_INFO.JOB``
is the two-bit tag zero-extended into the common three-bit field, so bit 6
reads zero.

Descriptor fetch and validation
-------------------------------

A fetch pointer runs ahead of ``DESC_HEAD``. A descriptor read
(``fe_reader_desc_valid``, address ``DESC_BASE + 64 × index``) is requested
when ``ENABLE`` is set, no halt is under way, the fetch pointer differs from
``DESC_TAIL``, the unit clocks have run for two cycles and the credit has
room. The reader issues it on ID 1. The credit (``desc_used``) counts every
descriptor from its request until it is taken into the job table or dropped,
against four entries, so every read has a buffer entry before it issues and
``buffer_fe_desc_valid`` needs no ready. At most four descriptor reads are
outstanding.

Each beat goes through two stages. The first registers the fields of words 0
to 7. The second applies the six rules in the specified order (opcode, V,
alignment, row end, then scale and top-p for a sample job only) and pushes the
descriptor with its ring index and status into a four-entry buffer. The row
end is formed as a 41-bit sum, so a row that ends at exactly 2^40 passes.

Job table and dispatch
----------------------

The descriptor at the head of the buffer is taken into the job table when
fewer than four tags are held, a completion slot is free, and either no halt
is under way or a descriptor error halt is draining. The take gives the next
tag in turn, stores the job (``topp_job_t``) and the record fields (opcode,
``IRQ`` flag, cookie, ring index), advances ``DESC_HEAD`` and reserves a
completion slot. ``CTRL.ENABLE`` gates the fetch only, so descriptors already
fetched are still taken after ``ENABLE`` is cleared.

Jobs are dispatched to the reader in tag order on ``fe_reader_job``, a job
that failed validation included, with its status. On the cycle after each
handshake the same job is repeated on ``fe_units_job`` with
``fe_units_job_valid``.

The selector returns one ``job_result_t`` a job, in job order, and marks the
tag done. A job that failed validation keeps its own status, pass 0 and zero
results, whatever the selector reports for it.

Completion records
------------------

The record of the oldest done job is issued when the write stage is empty
and the tracker has room. Its tag is free from the next cycle, which ends the
job's count in ``IN_FLIGHT``, and ``PERF_PASSES`` adds its ``PASS`` in the
same cycle. The record is assembled by the common record cell with the token,
argmax, m and nucleus count as words 2 to 5, and the pass number and
``SKIPPED`` flag in bits [15:12] of word 1.

``shr_topp_frontend_write`` raises ``awvalid`` in the cycle after the issue
and ``wvalid`` only after the AW handshake, so the W beat never leads its AW.
Every write is a one-beat INCR burst of 64 bytes on ID 0 with all strobes,
``awcache`` 4'b0011 and ``awprot`` 0. A new record can be issued once the W
beat has gone, which gives one record every three cycles at most.

Each issued record leaves a ``record_tag_t`` (tag, ``IRQ`` flag, failed flag
and slot address) in a four-entry tracker. The B responses return in order on
ID 0 and pop it. A B response advances ``COMP_TAIL``. When it is OKAY it sets
``DONE`` and ``ERROR`` from the popped flags and counts ``PERF_JOBS``, so a
reused tag does not change the outcome of an earlier record. ``bready`` is
low from reset until the first cycle in which the unit clocks run, and high
from then on.

Interrupt, errors and counters
------------------------------

``DONE`` and ``ERROR`` set on a record's OKAY response and ``FATAL`` when a
halt completes. ``irq`` is registered from the next values of ``IRQ_STATUS``
and ``IRQ_ENABLE``, so it follows them in the same cycle.

The capture register takes one error event a cycle:

* A failing descriptor beat is registered with its ring index, and its
  address ``DESC_BASE + 64 × index`` is formed a cycle later (``SOURCE`` 0,
  ``JOB`` 0).
* A logits error from the buffer (``buffer_fe_err``: tag, response and first
  beat of the burst) is registered with the row of its tag, and its address
  ``ROW + 64 × beat`` is formed a cycle later (``SOURCE`` 1).
* A record answered with an error gives the slot address from the tracker,
  ``WRITE`` 1 and ``SOURCE`` 4.

When events meet in one cycle the descriptor read wins, then the logits read
and the completion write, and the others are dropped as later failures would
be. A clear leaves the last captured fields readable with ``VALID`` at 0.

``PERF_READ_BEATS`` counts ``buffer_fe_read_beat`` and ``PERF_WRITE_BEATS``
the W handshakes. A clear wins over a count in the same cycle.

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
       tag is held, every record is answered and the credit is zero,
       ``ENABLE`` clears, ``FATAL`` sets and the fetch pointer returns to
       ``DESC_HEAD``
   * - ``STOPPED``
     - ``STATUS.HALTED`` reads 1. A write of ``ENABLE`` = 1 returns to ``RUN``

A completion error takes the failing slot, ``COMP_TAIL`` before it advances,
and wins over a descriptor error in the same cycle. Later failures of the same
halt leave ``FATAL_INFO`` alone.

Unit clocks
-----------

The five enables are one registered signal, high in the cycle after any of:

* ``ENABLE`` set, no halt under way and ``DESC_HEAD`` different from
  ``DESC_TAIL``
* a descriptor request pending, a read under way, or a descriptor in the check
  stages or the buffer
* a tag held or a record not yet answered
* any of the five unit idle flags low

A doorbell or ``ENABLE`` write takes effect on the edge that ends the access,
the enables rise on the next edge, and the unit clocks tick from the second.
After the last B response the record count falls on that edge and the enables
on the next, so the units see no third edge. A descriptor beat reaches the
front end in the cycle after its R handshake and leaves the credit on the
next edge, which gives the same bound after the last R beat of a halt, as
long as the reader's and buffer's idle flags rise by then. While reset is held
the enables are forced high, so that the gated units are clocked in reset.
``STATUS.ASLEEP`` reads 1 when the enables are low.

Timing
------

The write strobes, the written data and the counter clear start at flops of
the ring registers, so no path runs from the APB inputs into the written
registers. ``make synth-topp-unit-frontend`` synthesizes the front end alone.
It gives 278.0 ps of setup slack at the slow corner in the path report, from
the descriptor error's flop through the error capture's address adder, and
26.1 ps in the layout estimate. The worst path from a chip port, from
``m_axi_bvalid`` into the error capture, has 511.0 ps. The unit has 14,048
cells and 3,672 registers.

Checker
-------

``shr_topp_frontend_checker`` is bound into every instance of the front end.
It asserts:

* reset: no APB response, ``irq``, valid output or ``bready``, and all unit
  enables high
* APB: setup before access, a stable access, no wait state, ``pslverr`` only
  with ``pready``
* stable payloads under valid on the descriptor request, the dispatch, AW and
  W, the fixed AW and W fields, and each W beat after its AW
* ``fe_units_job`` equal to the job of the dispatch handshake one cycle
  earlier, and never without one
* the descriptor credit equal to the reads under way, the check stages and
  the buffer, within four, and at most four reads outstanding
* no descriptor beat checked after a failed one until the halt ends, both
  fatal causes moving to ``DRAIN``, and a descriptor error halt ending with
  ``DESC_HEAD`` on the failed descriptor
* the halt completing only with no tag held, every record answered and the
  credit zero, then ``ENABLE`` clear and ``FATAL`` set
* the job count within four, a take only with room, a tag held from its take
  to its record's issue and not given again before, and a logits error only
  for a held tag
* tags given in turn, dispatch and results in take order, an invalid job's
  result with its status and pass 0, zero results on a nonzero status
* every record written to the next ring slot with its descriptor's cookie,
  opcode and index, its result fields, and zero reserved bits, and B
  responses matched to the records in the order sent
* unread plus reserved slots below ``COMP_SIZE``, and the tracker count equal
  to the records not answered
* ``irq`` equal to ``IRQ_STATUS & IRQ_ENABLE``, and ``DONE`` or ``ERROR`` set
  only on an OKAY B
* each counter stepping by its own event, ``PERF_PASSES`` equal to the sum of
  the recorded passes, and a clear winning
* the five enables equal, nothing outstanding and every unit idle while they
  are low, a descriptor request only after two enabled cycles, the enables
  high after any work and low one edge after the block has nothing left, and
  ``bready`` rising only after the clocks ran
* ``bready`` never falling out of reset, which holds while the unit clocks are
  stopped too, since the front end runs on the free clock
* the first error kept, an event taken into an empty or cleared capture, a
  logits error captured with its job, response and burst address

Front end
=========

The front end (``shr_frontend``) is the only unit on the free-running clock.
It holds the APB registers, reads descriptors from the ring, validates them,
keeps the job table, writes completion records, drives the interrupt and
decides when the six other units get their clocks. The register map, ring
rules, descriptor and record layouts are those of the interface
specification. This note covers how the unit is built and the choices we made
where the specification leaves room.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``shr_frontend``
     - Register state, descriptor fetch, descriptor buffer, job table,
       dispatch, completion records, counters, error capture, clock enables
   * - ``shr_halt_control`` (common)
     - ``CTRL.ENABLE``, halt states and ``FATAL_INFO``
   * - ``shr_job_pointers`` (common)
     - Take, dispatch, record and answer pointers and their counts, with a
       tag held until its record is answered
   * - ``shr_ring_regs`` (common)
     - Register decode, read data, ``pslverr`` and write strobes, with the
       ``ID`` value as a parameter
   * - ``shr_ring_regs_pkg`` (common)
     - Register offsets, ring types, register view and write strobes
   * - ``shr_frontend_check``
     - Four-stage descriptor decode and validation pipeline
   * - ``shr_frontend_pkg``
     - ``ID`` value, descriptor and job-record types, halt states

The register decode is the same module in both blocks, because the two
register maps differ only in the ``ID`` value and in what the four counters at
0x060 to 0x06C count. The counters reach it as an array in the register view,
in address order (``PERF_PASS1``, ``PERF_PASS2``, ``PERF_READ_BEATS``,
``PERF_JOBS``).

The pieces that the quantizer's front end needs unchanged are common modules
shared by both blocks: ``shr_apb_access`` (APB phases and registered
responses), ``shr_desc_ring`` and ``shr_comp_ring`` (ring registers, fetch
pointers and completion slot reservation), ``shr_comp_record`` (record
layout), ``shr_irq_regs``, ``shr_err_capture`` and ``shr_clock_enable``.

APB port
--------

The response is prepared one cycle ahead. In every cycle where ``psel`` is
high and no transfer completes, the read data, ``pslverr`` and the decision to
write are registered, and ``pready`` rises in the next cycle. In a normal
access that cycle is the setup phase, so the access phase completes with no
wait state. An access started during reset sits in its access phase with
``pready`` low, and its response is captured in the first cycle out of reset,
so it completes one cycle later.

Writes take effect at the end of the access phase, with the decision made in
the setup phase. The write's target offset and ``pwdata`` are registered there
too, and the strobe of the access phase comes from the write decision's flop
alone, because APB holds ``paddr`` and ``pwdata`` from the setup phase through
the access phase. No path then runs from a chip port into the written
registers, which keeps the APB inputs within their 1,000 ps budget. An access
abandoned after its setup phase, which APB forbids, would still write. A write with a partial ``pstrb``, a write to an unmapped
offset, and a write to a ring base or size while ``ENABLE`` or ``BUSY`` is set
answer ``pslverr`` and change nothing. Writes to read-only registers are
ignored and answer OKAY. ``DESC_TAIL`` and ``COMP_HEAD`` values at or past the
ring size are ignored and also answer OKAY. A ring size below two is outside
the specified range, and its write answers ``pslverr`` and changes nothing.
Accepting it would let a descriptor be fetched that can never take a
completion slot, and the block would stay busy with its ring sizes locked.

Descriptor fetch
----------------

A fetch pointer runs ahead of ``DESC_HEAD``. A read (one beat, class
``CLASS_DESC``, at ``DESC_BASE + 64 × index``) is issued when ``ENABLE`` is
set, the block is not halting, the fetch pointer differs from ``DESC_TAIL``
and the descriptor buffer has room for the beat. Room counts reads under way,
descriptors in the check pipeline and descriptors held, against two entries.
``fe_axi_beat_ready`` is therefore high whenever the unit is out of reset.

Each returning beat goes through the check pipeline:

#. decode of the descriptor words
#. page count, last-page tokens, k + 5, rules 1 and 2 in order, alignment,
   the query and output ranges (or the append's block-table range)
#. ``full_select``, the selected count s = min(n, k + 5), the attend
   block-table range, the page-list beat count ceil(s / 32)
#. the page-list range and the final status

The checked descriptor is pushed into a two-entry buffer. The pipeline never
stalls, because the buffer credit already covers every beat in it.

Job table
---------

A descriptor at the head of the buffer is taken into the job table when fewer
than four jobs are in the table, a completion slot is free and the block is
not halting. ``CTRL.ENABLE`` does not gate the take, so descriptors already
fetched complete after ``ENABLE`` is cleared. The take loads
``fe_all_job_params[tag]`` and the record fields (cookie, opcode, ring index,
selected count), advances ``DESC_HEAD`` and reserves a completion slot.

Tags are handed out 0, 1, 2, 3 in order by four pointers that chase each
other: take, dispatch, record write and retirement. They and their counts
live in ``shr_job_pointers``, shared with the quantizer, which frees a tag at
the record's issue where the engine frees it at the record's B. The dispatch pointer
offers valid jobs to the walker in order and steps over invalid ones without
a handshake. An invalid job is marked done when it is taken and carries its
validation status. A valid job is marked done by ``walker_fe_done`` or
``output_fe_done``, which may arrive for any tag in any order, and takes the
status of the report.

The record pointer writes the record of the oldest job once it is done, as one
beat with ``len`` 0. Several records can wait for their B responses. A job
leaves the table on its B response, which advances ``COMP_TAIL``, so
``fe_all_job_params[tag]`` holds from the take until the record is answered.

Completion slots are reserved with a third ring index, the slot after the last
reserved one. A take is allowed when the index after it differs from
``COMP_HEAD``, which keeps at most ``COMP_SIZE`` − 1 records unread or
reserved. A ring with fewer than two entries never frees a slot.

Interrupt and counters
----------------------

On a record's OKAY response ``DONE`` sets when the descriptor had the ``IRQ``
flag and ``ERROR`` sets when the status is nonzero. ``FATAL`` sets when a halt
completes. A cause set in the cycle of its write-one-to-clear stays set.
``irq`` is registered from the next-state values, so it changes in the same
cycle as ``IRQ_STATUS``.

``PERF_PASS1`` and ``PERF_PASS2`` count cycles with ``walker_fe_pass1`` and
``walker_fe_pass2`` high, ``PERF_READ_BEATS`` counts ``axi_fe_read_beat``
pulses and ``PERF_JOBS`` counts completion records answered OKAY.
``CTRL.CLEAR_COUNTERS`` wins over a count in the same cycle.

Error capture
-------------

``ERR_ADDR_LO``, ``ERR_ADDR_HI`` and ``ERR_INFO`` read one capture register
held in the front end. The AXI engine reports every failing R beat and B
response as an error event (``axi_fe_err`` with ``valid`` high for one cycle),
and the register is updated from these events as follows.

* An event is taken when no capture is held. Later events are dropped until
  software clears the capture.
* Any accepted write to ``ERR_INFO`` clears the capture at the end of its
  access phase. A write with a partial ``pstrb`` answers ``pslverr`` and
  clears nothing.
* An event in the same cycle as a clear is taken, so the new failure stays
  captured.
* A clear drops only ``VALID``. The address and the other fields keep their
  old values until the next event.

The capture is held here rather than in the AXI engine because the engine's
clock is stopped whenever the block is idle, for example after a fatal halt,
and a clear sent to it then would be lost. On the free-running clock the
capture holds and clears whether or not the other units are clocked. The AXI
engine keeps its busy flag high in the cycle before every event, so an event is
never left standing under a stopped clock.

Fatal halt
----------

The halt is a three-state machine in ``shr_halt_control``, shared with the
quantizer. The engine's drain waits for an empty job table and no descriptor
read outstanding.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Behaviour
   * - ``RUN``
     - Normal operation. A descriptor beat with ``error`` or a completion B
       response other than OKAY records ``FATAL_INFO`` and moves to
       ``DRAIN``. The check pipeline and the descriptor buffer are flushed in
       the same cycle
   * - ``DRAIN``
     - No fetch and no take. Jobs in the table are still dispatched, finish
       and write their records. Descriptor beats still outstanding are
       accepted and dropped. When the table is empty and no descriptor read is
       outstanding, ``ENABLE`` clears, ``FATAL`` sets, the fetch pointer
       returns to ``DESC_HEAD`` and the state moves to ``STOPPED``
   * - ``STOPPED``
     - ``STATUS.HALTED`` reads 1. A write of ``ENABLE`` = 1 returns to
       ``RUN`` and fetching resumes at ``DESC_HEAD``

Decisions the interface specification leaves open:

* ``FATAL_INFO`` keeps the first failure of a halt. A second failure during
  ``DRAIN`` (a later record's B error) is not recorded and does not extend the
  halt.
* Jobs that are in the table but not yet dispatched when the halt starts are
  still dispatched, since the specification requires every job in the table to
  write its record.
* A write of ``ENABLE`` during ``DRAIN`` changes the bit but does not restart
  fetching, and the end of the drain clears ``ENABLE`` whatever was written.
* A completion error takes the ring index of the failed slot, which is
  ``COMP_TAIL`` before it advances. Its job raises neither ``DONE`` nor
  ``ERROR``.

Clock enables
-------------

All six enables are one registered signal, high in the cycle after any of:

* ``ENABLE`` set with no halt under way and ``DESC_HEAD`` different from
  ``DESC_TAIL``
* a descriptor read pending, under way, in the check pipeline or held
* a job in the table
* ``axi_fe_busy``

A read is issued only when the enables have been high for the two cycles
before the request appears, so the AXI engine is clocked when it sees it. A
doorbell that lands while the previous record is being written keeps the
enables up because the job stays in the table until its B response and the
posted descriptor holds them after that. Posted descriptors are left out
during a halt, because ``ENABLE`` stays set until the edge after the drain
ends and would otherwise hold the enables one edge past the bound after the
last R beat or B response. ``STATUS.ASLEEP`` reads 1 when all
enables are low.

The enables are the one unit output that does not come straight from a flop.
They are ORed with the synchronized reset, so that the gated units are clocked
and reset while the block is in reset even from a start state in which the
reset never falls. Both terms come from flops on the same clock and change
just after its rising edge, and the clock gate's latch samples the enable only
while the clock is low, so the OR cannot glitch a gated clock.

Reset values
------------

Every register resets to zero apart from ``ID``, ``VERSION`` and
``STATUS.ASLEEP``. The ring sizes reset to zero, so a doorbell is ignored until
software programs them.

Verification
------------

``make test-frontend`` builds a small C program against the software header,
which emits the header's offsets, masks, shifts and codes as SystemVerilog
constants. The testbench makes every register access, builds every
descriptor and decodes every record through those constants, and compares the
header's opcodes, status codes, read classes and write points with the shared
package, so a header that disagrees with the RTL fails the test. The testbench plays the AXI engine,
the walker and the output unit with random backpressure, random latencies and
done reports in any job order, and computes validation status, job fields and
record contents from its own model of the specification. It covers register
access (reset values, read-write masks, read-only registers, strobes,
unmapped offsets, an access held over reset and accesses in the first cycle
after reset), every validation rule and their order, ring wrap, empty and full
rings, four jobs in flight, out-of-order done reports, both fatal halts
(with a second failure during the drain) and resume, ``ENABLE`` cleared with jobs in flight, a reset in mid-traffic, the
clock enables against the doorbell and a random mix. The error capture is
checked against a model of the rules above: the first of two failures is kept,
a partial write clears nothing, and a clear meets an event from two cycles
before to two cycles after its transfer. The capture is read and cleared while
the other units are asleep, a new failure is taken when they next run, and a
failure that meets a clear is still held once they are asleep again. The random
mix adds events in 3% of the busy cycles and clears at random. The bound
checker ``shr_frontend_checker`` asserts the APB rules, handshake stability,
take, dispatch and record order, the descriptor credit, the capture rules, that
no error event arrives while the AXI engine is gated, and that no read is
issued within two cycles of the enables rising.

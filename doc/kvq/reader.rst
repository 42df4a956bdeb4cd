Page reader
===========

The page reader (``shr_kvq_reader``) takes dispatched jobs in order and issues
every read of the quantizer: the front end's descriptor reads, both block
tables and the K and V halves of every page. It gives each half a slot of the
page buffer's ring and closes every job with an end marker in that ring, so the
quantizer and the writer see jobs, pages and failures in order without any
other channel.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Holds
   * - ``shr_kvq_reader_table``
     - Job queue (head and next job), block-table lookahead, two beat pairs,
       table error events
   * - ``shr_kvq_reader_pages``
     - Page sequencer, entry select, frame addresses, failure checks, job close,
       four-entry page record queue
   * - ``shr_kvq_reader_frame``
     - Frame address and last-byte check, three stages
   * - ``shr_kvq_reader_issue``
     - Slot ring, K and V allocation, burst sequence, end markers
   * - ``shr_kvq_reader_arb``
     - AR arbitration and the AR output register
   * - ``shr_kvq_reader``
     - Descriptor request, stop flags per tag, idle flag

Jobs and block tables
---------------------

The reader holds two jobs: the head, whose pages are being sequenced, and the
next one. A job's tables are read one 64-byte beat at a time on ID 65, source
beat first and then the destination beat with the same index, so the two
beats of a pair map the same sixteen pages. Only one table read is out at a
time, because ID 65 is reused only after its beat has returned. Two pair
buffers hold the pair in use and the pair after it. A pair is reserved before
its first read is issued, so the beats always have room.

The lookahead reads pairs in order up to the beat that holds entry n − 1 and
then moves on to the next job, so the first pair of the next job is usually
present when the head job closes and the job boundary costs no read
latency. A pair lasts sixteen pages (about 2,000 cycles at one beat a cycle)
against about 610 cycles to read the next one at 300-cycle latency.

Pages
-----

For page p the sequencer selects entry p mod 16 of both beats of the head pair
and releases the pair after its last page or after page n − 1. The frame
address is formed at full width in three stages. The first stage adds the two
shifted copies of the frame number (frame × 8,704 = (frame << 13) + (frame <<
9) for the source, frame × 4,608 = (frame << 12) + (frame << 9) for the
destination). The second adds the pool, and also the offset of the last byte
(8,191 or 4,415). The third registers the base and the fault, which is any
bit of the last byte's address at or above bit 40.

A page leaves the pipeline either as a page record or, if a check fails, as
the job's failure. The checks follow the order of the specification: source
table beat, destination table beat, source fault, destination fault. The
first failing page stops the sequencer, and pages behind it in the pipeline
are dropped. A credit counter keeps the pages in the pipeline and the records
queued at four at most.

Closing a job
-------------

A job closes when its last page has left the pipeline, when a page has failed,
when it is stopped, or at once if it failed validation. The close waits until
no table pair of the job is held or in flight, so the end marker follows
every read of the job. A failing or stopped job drops its held pairs and starts
no new table read. The end record carries:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Job
     - Status
     - Page
   * - Failed validation
     - its status
     - 0
   * - Table error or address fault at page f
     - 0x11, 0x12, 0x21, 0x22 or 0x08
     - f
   * - Clean, or stopped by the buffer or the writer
     - 0
     - n

A stop names a job tag. Its flag is kept until the tag is dispatched again.
A stopped job sends no more pages to the issue stage, and records of it that
are already queued are dropped, but a half whose slot has been allocated is
always read whole so that it completes in the buffer. Because the sequencer
never passes a failing table beat or address fault, and page read failures
are carried by the halves themselves, the failing page does not depend on when
a stop arrives.

Slots and bursts
----------------

The issue stage allocates slots in ring order, K(p) and then V(p), each only
when fewer than eight slots are in use. ``quant_reader_free`` returns one slot
a pulse, in ring order. The slot entry leaves on ``reader_buffer_alloc`` in the
cycle in which the first burst is offered to the arbiter, so the buffer holds
it before the AR output register can present that burst. A half is eight
8-beat bursts in ascending address order with ``arid`` = slot × 8 + burst. An
end marker takes a slot and issues nothing.

AR channel
----------

Descriptor reads go first, then table reads, then page reads. The first two
are rare, so page reads are never held for more than a cycle or two. The AR
output register loads when it is empty or accepted, so one read can go out a
cycle. A half needs eight AR cycles against 64 R cycles. The descriptor port's
ready is low from a request until its beat has returned
(``buffer_fe_desc_valid``), which keeps ID 64 to one read at a time.

Idle
----

``reader_fe_idle`` is registered and is high when no job is held, the page
pipeline and record queue are empty, no slot is in use, no burst or AR is
pending and no descriptor or table read is outstanding. It resets high.

Rate
----

A slot lives from its allocation through the first AR, the memory latency,
64 beats, the maximum pipeline, its turn at the ring head and its drain, which
comes to about 450 cycles at 300-cycle latency. Eight slots turn in 512 cycles
at one beat a cycle, so the read rate holds while the quantizer takes each
complete half soon after it is offered. Every cycle the quantizer adds to the
turn of a half lengthens the slot life by about as much.

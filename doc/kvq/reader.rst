Page reader
===========

The page reader (``shr_kvq_reader``) takes dispatched jobs in order and issues
every read of the quantizer: the front end's descriptor reads, both block
tables and the K and V halves of every page. It gives each half a slot of the
page buffer's ring and closes every job with an end marker that travels beside
that ring, so the quantizer and the writer see jobs, pages and failures in
order without any other channel.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Holds
   * - ``shr_kvq_reader_table``
     - Job queue, head job register, block-table requests, pair store, issue
       order of the pairs in flight, table error events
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
     - Descriptor request register and read count, stop flags per tag, idle
       flag

Every output of the unit leaves a flop.

Descriptor reads
----------------

The front end reserves a descriptor buffer entry before it requests a read,
so the reader does not limit the reads on ID 64. A request is held in one
register until the arbiter takes it, and ``reader_fe_desc_ready`` is low while
that register is full, which allows a request every other cycle. The reader
counts the reads outstanding on ID 64 (up to eight) only for its idle flag,
decrementing on every ``buffer_fe_desc_valid``, including beats that the front
end discards after a read error.

Job queue
---------

Every dispatched job stays in an eight-entry queue (``JOBS``) from dispatch to
its close, in dispatch order. Jobs that failed validation are queued like the
rest. The oldest job is the head, whose pages are sequenced, and a copy of it
is kept in its own register, loaded as the previous head leaves. The queue
cannot overflow, because a tag is freed only after the job's close, and
``reader_fe_job_ready`` is registered from the count after the cycle's
dispatch and close.

Block-table queue
-----------------

Each beat of a job's tables is read as a pair: the source beat and then the
destination beat with the same index, so the two map the same sixteen pages.
The reader chooses one pair at a time into a request register, and its two
reads leave on consecutive AR handshakes. Up to four pairs (eight reads) are
outstanding on ID 65. They return in issue order, and a four-entry queue of
the pairs taken gives each arriving beat its store entry and the address it
was read from.

The pair store has five entries, one more than the pairs in flight. An entry
is taken when its pair is chosen and holds the job tag, the beat index, both
beats with their responses, and a drop flag. The source and destination beats
are separate arrays of 2,560 bits each. The entry states are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - Free
     - Can be chosen
   * - Pending
     - Chosen, held in the request register, first read not yet taken
   * - Flight
     - First read taken, both beats still to land
   * - Full
     - Both beats landed, waiting for the page sequencer

Pairs are chosen by these rules, and a head request wins when both are ready:

* The head job reads its beats in order, at most one beat past the beat it is
  consuming, and never past the beat holding entry n − 1. It needs one free
  entry.
* Each job behind the head has only its first pair read ahead, in dispatch
  order. Such a request needs two free entries, so one entry is always left
  for the head job's next beat. Without that reservation a long job followed
  by one-page jobs can find the store full of their first pairs, and it stops
  at its second beat with no entry for it.
* Jobs that failed validation read no table and are passed over.

When a job becomes the head, its first pair may already be in the store, and
it goes on from beat 1. For timing, the head job's window and the readiness of
the next job behind it are registered. Each is held low for a cycle after it
changes, which delays a choice by a cycle at most. A pair lasts sixteen pages
(about 2,000 cycles at one beat a cycle) against about 300 cycles to read the
next one at 300-cycle latency.

Pages
-----

For page p the sequencer asks for the store entry of the head job and beat
p / 16, matched by tag and beat, never by store position. The match is
registered, and it is cleared for one cycle after a pair is released or the
head leaves, which costs one cycle in sixteen pages. The sequencer selects
entry p mod 16 of both beats and releases the pair after its last page or
after page n − 1. The frame address is formed at full width in three stages.
The first stage adds the two shifted copies of the frame number (frame × 8,704
= (frame << 13) + (frame << 9) for the source, frame × 4,608 = (frame << 12) +
(frame << 9) for the destination). The second adds the pool, and also the
offset of the last byte (8,191 or 4,415). The third registers the base and the
fault, which is any bit of the last byte's address at or above bit 40.

A page leaves the pipeline either as a page record or, if a check fails, as
the job's failure. The checks follow the order of the specification: source
table beat, destination table beat, source fault, destination fault. The
first failing page stops the sequencer, and pages behind it in the pipeline
are dropped. A credit counter keeps the pages in the pipeline and the records
queued at four at most. Because a beat's response travels with its entry, a
table error fails the first page that the beat maps, however many pairs are
outstanding.

Closing a job
-------------

A job closes when its last page has left the pipeline, when a page has failed,
when it is stopped, or at once if it failed validation. A failing or stopped
head job marks every store entry of its own as dropped, in the cycle the
failure or stop is seen:

* A full entry is freed at once.
* A pending entry whose first read has not been taken is freed, and its pair
  is never issued.
* An entry in flight stays until its destination beat lands, and is then
  freed. Its beats are consumed in order and discarded.

The close waits until no entry of the job is left, so the end marker, and
with it the job's completion and the reuse of its tag, follows every table
read of the job. A dropped entry never matches the page sequencer, and since
the tag is free again only after the close, no later job can take its beats.
Every failing table beat is reported on ``reader_fe_err`` with the tag of the
job that read it and the beat's address, also when its pair was dropped.

The end record carries:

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
8-beat bursts in ascending address order with ``arid`` = slot × 8 + burst.

An end marker goes out on the same interface with kind ``HALF_END`` but takes
no slot, so a one-page job holds two. The issue stage counts markers from
their placement to ``buffer_reader_marker_free`` and places one only while the
buffer's queue of eight has room.

AR channel
----------

The arbiter loads the AR output register when it is empty or accepted, so one
read can go out a cycle. Its order is:

#. The destination read of a block-table pair whose source read was taken.
#. A descriptor read.
#. The source read of a block-table pair.
#. A page read.

Because the second read of a pair goes first and the register loads only once
the previous read is accepted, the two reads of a pair take consecutive AR
handshakes with nothing between them. Descriptor and table reads are rare, so
page reads are never held for more than a few cycles. A half needs eight AR
cycles against 64 R cycles.

Idle
----

``reader_fe_idle`` is registered and is high when no job is queued, the page
pipeline and record queue are empty, no slot or marker is in use, no burst,
pair request or AR is pending and no descriptor or table read is outstanding.
It resets high.

Rate
----

A slot lives from its allocation through the first AR, the memory latency,
64 beats, the maximum pipeline, its turn at the ring head and its drain, which
comes to about 450 cycles at 300-cycle latency. Eight slots turn in 512 cycles
at one beat a cycle, so the read rate holds while the quantizer takes each
complete half soon after it is offered. Every cycle the quantizer adds to the
turn of a half lengthens the slot life by about as much.

For one-page jobs back to back the store holds the head job's pair and the
first pairs of up to three jobs behind it, which covers the table latency of
the next jobs while the head's two halves are read.

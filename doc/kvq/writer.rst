Writer
======

The writer (``shr_kvq_writer``) turns the quantizer's headers and beats into
AXI write bursts, interleaves the front end's completion records, follows
every burst to its B response and retires pages and jobs.

Bursts
------

Headers and beats enter through two small queues whose readies are flops. A
header is taken whole and cut into bursts: a K or V header gives four 8-beat
bursts at ``dst_frame`` plus 0, 512, 1,024 and 1,536 (plus 2,048 for V), a
trailer header one 5-beat burst at plus 4,096. Each burst pushes its AW entry
and its tracking entry in one cycle, then moves its beats into the W queue and
marks the last. A completion record waiting in its holding register goes out
as a one-beat burst at the next burst boundary, when fewer than three records
have their B outstanding. Every burst uses ID 0, INCR,
64-byte beats and full strobes, and W bursts follow the AW order because both
queues are filled in the same order.

The AW and W ports are driven from registers behind their queues, so the bus
sees no entry mux and each channel still moves one transfer a cycle.

A page is 69 beats and nine burst starts, about 80 cycles against the 128 of
its reads, so the W channel keeps up with one page per 128 cycles with room
to spare.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Queue
     - Depth
     - Use
   * - Headers
     - 2
     - Quantizer headers
   * - Intake
     - 2
     - Quantizer beats
   * - AW
     - 2
     - Address entries, then one output register on ``m_axi_aw*``
   * - W
     - 4
     - Beats, then one output register on ``m_axi_w*``
   * - Tracking
     - 32
     - One entry a burst until its B, about three pages (nine bursts each)
       and three records
   * - Records
     - 3
     - The tag of each record with B outstanding
   * - Ends
     - 8
     - One entry a job until its bursts are answered, one for each tag

Tracking and retirement
-----------------------

With a single write ID the B responses return in AW order, so the head of the
tracking queue names the burst of every response. Per job tag we keep the
first write error (status and page), a flag for a bad burst in the current
page, the count of leading pages retired OKAY and the non-finite flag of
those pages. A page retires with its trailer's B and counts for the job when
all nine bursts answered OKAY and the job has seen no write error.

An end header takes an entry in the ends queue with the number of bursts
issued before it. The job retires when the count of answered bursts reaches
that number, which closes a part-written page without waiting for bursts that
were never sent. With read failure at page f (n when clean) and first write
failure at page p, the job reports the write status and p when p < f, and
the read status and f otherwise. Jobs retire one at a time in job order.

``bready`` rises on the first edge of the unit clock after reset and stays
high. The idle flag is high in reset and whenever no header, beat, burst or
response is held.

Write errors
------------

The first failing response of a job sets its failed flag, sends the reader
``writer_reader_stop_*`` once and raises the error event (every failing
response raises one). From then on no burst of the job is started: the rest
of the current header's beats, and every later header of the job with its
beats, are taken and dropped. Bursts already queued complete as usual. The
flag clears when the job retires, before its tag can be used again.

The completion record's response goes to the front end on
``writer_fe_comp_b_*`` with the record's ``comp_tag_t`` (tag, interrupt flag
and failed flag) taken from the records queue, so the front end raises
``DONE`` and ``ERROR`` after the tag has been reused. Records are answered in
the order sent because every burst uses one ID. The error event of a failed
record write carries the record's tag.

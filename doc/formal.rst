Formal proofs
=============

We prove with SymbiYosys the properties that simulation reaches least easily:
order and loss in the queues, ownership of reorder-buffer slots and job tags,
the append hazard and the order and kept set of the top-k heap. Each proof
wraps one module, or a module and its neighbour, in a harness under
``dv/formal`` whose inputs are free except for
the rules the surrounding units keep. The harness holds a model of what the
specification expects and compares the design with it in immediate
assertions, because the proof tools take no SVA sequences.

``make formal`` runs every proof, four at a time, and prints each proof's
engine, mode, depth and run time. A proof that fails, times out (300
seconds, twice that for ``kvq_frontend_jobs``) or ends undecided fails the
target, and so does a cover statement that is not reached. Reset is held in
the first cycle only, so the unbounded proofs cover every state reachable from
reset and the bounded ones every state reachable
within their depth. The heap check starts instead from a set of states that
contains the reset state, as described under Heap.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 18 24 22 22 14

   * - Proof
     - Design
     - Size
     - Engine and mode
     - Run time
   * - ``fifo``
     - ``shr_fifo``
     - 4 entries of 4 bits
     - smtbmc with yices, k-induction of depth 8
     - 3 s
   * - ``axi_queue``
     - ``shr_axi_queue``
     - 4 entries of 3 bits, 2 lanes
     - smtbmc with yices, k-induction of depth 8
     - 7 s
   * - ``mul_queue``
     - ``shr_mul_queue``
     - 3 entries of 4 bits
     - smtbmc with yices, k-induction of depth 8
     - 4 s
   * - ``walker_hazard``
     - ``shr_walker_hazard``
     - 4 entries, 3-bit frames
     - abc pdr, unbounded
     - 4 s
   * - ``frontend_jobs``
     - ``shr_frontend``, whole
     - shipped size (4 job tags)
     - smtbmc with yices, k-induction of depth 12
     - 14 s
   * - ``axi_rd_issue``
     - ``shr_axi_rd_issue``
     - 4 slots
     - abc pdr, unbounded
     - 34 s
   * - ``axi_rob``
     - ``shr_axi_rd_issue`` and ``shr_axi_rob``
     - 2 slots, bursts of 1 or 2 beats
     - abc bmc3, bounded to 16 cycles
     - 62 s
   * - ``axi_rob_cover``
     - as ``axi_rob``
     - as ``axi_rob``
     - smtbmc with yices, cover to 16 cycles
     - 14 s
   * - ``topk_heap``
     - ``shr_topk_heap``, whole
     - 8 entries, k of 1 to 8, ranks 0 to 3
     - smtbmc with bitwuzla, bounded to 8 cycles from any idle heap
     - 38 s
   * - ``topk_heap_cover``
     - as ``topk_heap``
     - as ``topk_heap``
     - smtbmc with bitwuzla, cover to 8 cycles
     - 9 s
   * - ``topk_heap_deep``
     - as ``topk_heap``
     - as ``topk_heap``
     - smtbmc with bitwuzla, bounded to 12 cycles from any idle heap
     - 310 s
   * - ``topk_heap16``
     - ``shr_topk_heap``, whole
     - 16 entries, k of 1 to 16, ranks 0 to 3
     - smtbmc with bitwuzla, bounded to 9 cycles from any idle heap
     - 368 s

Run times are wall-clock seconds of one ``make formal`` with the ten proofs
sharing four cores while the machine carried other work (load average 29 to
34 on 8 cores), so they are upper figures. The whole target took 62 seconds.
The two bounded checks start first because they run longest.
``topk_heap_deep`` and ``topk_heap16`` run longer than the proofs' time limit
allows under such load, so they are not part of ``make formal``. ``make
formal-topk-deep`` runs the two side by side, and the table gives its times at
a load average of about 60. ``topk_heap_deep`` alone took 157 s at a load
average of about 40.

Queues
~~~~~~

The three queue harnesses number every push and every pop and track one
entry, chosen freely, from its push to its pop. The numbering and the tracked
entry come from one module, ``shr_queue_tracker``, that all three use. They
prove that:

* the occupancy equals pushes minus pops and never passes the depth;
* the head is valid exactly when the queue holds an entry;
* the tracked entry leaves at its own pop number, with the data (and for
  ``shr_axi_queue`` the lane) it was pushed with.

Because the tracked entry is any entry, nothing is lost, duplicated or
reordered. For the induction each harness also states where the tracked entry
sits in the queue's storage, and that the ring pointers follow the occupancy.
These assertions are proved with the rest.

``shr_axi_queue`` and ``shr_mul_queue`` have no push ready, so their harnesses
push only into room the caller has reserved, counting the pop of the same
cycle. ``shr_axi_queue`` also gets one-hot lanes.

Append hazard table
~~~~~~~~~~~~~~~~~~~

The harness keeps a model of the entries: an entry lives from its job's make
to its job's clear, and holds the frame of the make. It proves that both
lookups hit exactly when a live entry of another job holds the frame, that a
summary read issued only on a miss never meets a live entry for its frame,
and that a cleared entry no longer hits. The walker makes an entry once per
append and never clears the entry of the job making one in the same cycle,
and the harness assumes both.

Job table
~~~~~~~~~

The whole front end is free at its ports, APB included, with a property
module bound into it. The model follows each job tag from take to issued
record to answered record, numbering takes. It proves that a tag is taken
only when free, that is after the B response of its previous record, and
that records are issued in take order, each once, for jobs that are done.
Done reports are assumed to come once per job, for a taken job that passed
validation, and a B response only for a record beat already sent.

The proof is by k-induction, so the model also states how the table's
pointers and counts match it (take, record and retire pointers, the job and
unwritten counts, and each tag's state, done and valid flags). These
strengthening assertions are proved with the rest. The tag model and these
assertions sit in ``shr_jobs_formal_model``, which both front ends' harnesses
instantiate, with a parameter for a tag that frees at the record's issue (the
quantizer) or at its answer (the engine), as the pointers themselves are one
common module.

Read issue and the reorder buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``axi_rd_issue`` proves without bound that only one port is taken at a time,
slots are handed out in ring order and never while still in use, and every
burst gets exactly one AR of its requested length, none for an end marker.
The reorder buffer is modelled as freeing the oldest slot, once its AR has
gone out.

``axi_rob`` joins read issue and the reorder buffer. A memory model accepts
every AR and returns each burst's beats in order per ID, bursts in any order,
with data naming the slot and beat. The consumers' readies and R-channel
valid are free. The check proves, to 16 cycles from reset, that:

* beats are delivered in issue order, each beat of each burst exactly once,
  on the lane of its class and with the data that arrived for it;
* a slot is released exactly at its last delivered beat;
* once every beat of the oldest slot has arrived and every consumer is
  ready, a beat is delivered within 8 cycles.

This proof is bounded because abc pdr did not decide it: a run at 4 slots
was stopped after nine minutes without a result. k-induction would need
strengthening assertions on the skid queues and bank contents against the
model, which are not written. A cover run in the same target
(``axi_rob_cover``) shows that 16 cycles are enough for four slots to be
delivered, so both slots are used twice within the bound.

Heap
~~~~

The harness ``shr_topk_heap_formal`` holds the whole heap, ``shr_topk_heap``
at ``HEAP_SIZE`` = 8: level 0 in a ``shr_topk_level`` stage, and the tail with
level 1 in flops, level 2 in the RAM wrapper (4 words, which the wrapper keeps
in flops at this size) and the leaf at position 8. In front of it sits the
selector's rule: a score fills an open position while fewer than k are kept,
else it replaces the root only when it ranks above it. k is chosen once, from
1 to 8. Scores come at most one per four cycles with free ranks and ascending
pages. A dropped score never reaches the heap, so the harness spaces dropped
scores like the others. Ranks are 2 bits wide in the check (``RANK_W`` set by
``SHR_TOPK_RANK_W``), because a depth-12 run at 32 bits was stopped at step
11 after seven minutes.

The check does not start from reset alone. Reset clears the pipeline's valid
flops but not the storage, and the harness lets the storage and its model start
from any state that a run leaves when no operation is in flight:

* count entries from 0 to k in heap order, with distinct pages, and any values
  in the other positions and in every data register of the pipeline;
* earlier scores have pages below 16 and new scores pages above;
* an earlier score that is not kept, the tracked entry or the strongest
  dropped score, was dropped or evicted from a full heap and ranks below the
  root.

The empty heap after reset is one of these states. The check then proves, at
every cycle in which no operation is in flight or entering, that:

* no kept entry ranks below its parent, over all four levels;
* a freely chosen entry is kept exactly once from its arrival until it is
  dropped or evicted, and not at all before or after;
* the root ranks above every score dropped or evicted so far;

and in every cycle, that the RAM level's single port sees at most one access.
Because every entry can be the tracked one, no entry is lost or duplicated, and
with heap order and the dropped scores below the root the kept set is exactly
the k highest.

``topk_heap`` is bounded to 8 cycles: one operation from entry to its last
write at the RAM level and the leaf, checked on the settled heap. Since its
starting states include every state a run can leave with the heap idle, the
check carries over from one idle cycle to the next. It therefore covers every
run at this size in which operations enter at least seven cycles apart, which
includes the engine's rate of one score per eight cycles. ``topk_heap_deep``
is bounded to 12 cycles and adds two operations four cycles apart, both
checked once settled. A cover run (``topk_heap_cover``) reaches an insert into
the leaf, a replace that pulls the leaf up, and a full heap that has dropped a
score settled after an operation, all within 8 cycles.

At 8 entries the tail follows level 0 directly, so the chaining of levels in
front of the tail in ``shr_topk_heap`` is not instantiated. ``topk_heap16``
repeats the one-operation check at 16 entries (levels 0 and 1 in front of the
tail, the flop level, 8 RAM words and the leaf), bounded to 9 cycles because
an operation takes one cycle more there.

The check is bounded because no unbounded proof closed. abc pdr on the same
harness from reset at 2-bit ranks was stopped after 40 minutes without a
result. k-induction would need assertions on every state of an operation in
flight, which are not written. From reset alone, filling the 8 positions takes
34 cycles, and a bounded run from reset reached depth 15 in three and a half
minutes.

Parameters for proofs
---------------------

The proofs set sizes through these parameters. Each defaults to the shipped
value, so the shipped design does not change.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Module
     - Parameter
     - Default
   * - ``shr_axi_rd_issue``, ``shr_axi_rob``
     - ``SLOTS``
     - ``ROB_SLOTS`` (64)
   * - ``shr_axi_rob``
     - ``DATA_BITS``
     - ``DATA_W`` (512), the data bits of a beat kept in the banks
   * - ``shr_walker_hazard``
     - ``FRAME_HI_BITS``
     - ``ADDR_W`` − 9 (31)
   * - ``shr_topk``, ``shr_topk_heap``, ``shr_topk_tail``
     - ``HEAP_SIZE``
     - ``HEAP_SIZE_MAX`` (256), also set by the top
   * - ``shr_topk_pkg``
     - ``RANK_W``, by the define ``SHR_TOPK_RANK_W``
     - 32

Assertions in simulation
------------------------

Every proved property is also a concurrent assertion in a bound checker, so
it runs in each unit and top-level test:

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Proof
     - Checker
     - Assertions
   * - Queues
     - ``shr_queue_checker``
     - ``queue_no_overflow``, ``queue_count``, ``queue_head_when_filled``,
       ``queue_pop_in_order`` against a shadow queue, bound into
       ``shr_fifo``, ``shr_axi_queue`` and ``shr_mul_queue``
   * - Hazard table
     - ``shr_walker_checker``
     - ``hazard_summary_lookup``, ``hazard_append_lookup``,
       ``hazard_entry_clears``, ``hazard_make_clear_apart``, with the existing
       ``no_summary_read_on_hazard`` and ``hazard_entry_not_reused``
   * - Job table
     - ``shr_frontend_checker``
     - ``entry_taken_when_free``, ``record_of_done_entry``,
       ``record_in_take_order``, ``answer_of_issued_record``
   * - Heap
     - ``shr_topk_checker``
     - ``heap_order`` and ``heap_kept_exact`` over every position, the RAM
       level from a shadow copy of its write port, ``root_above_dropped``,
       ``ram_level_port`` and ``ram_read_matches_shadow``, with the existing
       ``heap_size``
   * - Read issue and reorder buffer
     - ``shr_axi_checker``
     - ``a_one_port``, ``a_slot_ring_order``, ``a_ar_per_burst``,
       ``a_delivery_lane``, ``a_delivery_data``, ``a_slot_free_at_last``,
       ``a_head_drains``, with the existing ``a_id_once``, ``a_r_known_id``,
       ``a_delivery_order`` and the slot count

Deliberate test faults
----------------------

``make formal-faults`` shows that each proof can fail. It copies one RTL file
to the build folder, changes one line of the copy as below, points a copy of
the proof at it and expects a counterexample. These are deliberate test
faults, never applied to the design.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Proof
     - Fault
     - Failing assertion
   * - ``fifo``
     - The write pointer also moves on a refused push into a full FIFO
     - Write pointer no longer at read pointer plus occupancy, step 2
   * - ``axi_queue``
     - A push goes to a free head past entries waiting in the buffer
     - Occupancy differs from pushes minus pops, step 4
   * - ``mul_queue``
     - A push in a pop cycle is written one slot too high
     - Tracked entry not at its place in the shift register, step 3
   * - ``walker_hazard``
     - An entry made in the cycle another job's entry clears is lost
     - Summary read issued against a live entry, step 3
   * - ``frontend_jobs``
     - The take allows a fifth job, into the tag of the oldest one
     - Tag taken while not free, step 11
   * - ``axi_rd_issue``
     - A request is granted with every slot in use
     - Slot allocated while still in use, step 6
   * - ``axi_rob``
     - The drain reads a slot before all its beats are written
     - Beat delivered before it arrived, step 6
   * - ``topk_heap``
     - A replace at the RAM level pulls the leaf up only when it ranks above
       the item
     - Kept entry ranks below its parent, step 7

The faults are listed in ``dv/formal/faults.csv``.

Not covered
-----------

* The heap check runs at 8 entries with 2-bit ranks and is bounded. Runs in
  which three or more operations follow each other at four to six cycles
  with no idle cycle between them are checked in simulation only. That the
  starting states include every state a run leaves with the heap idle is
  argued above, not proved.
* The check at 16 entries, which covers the levels chained in front of the
  tail, and the check of two overlapping operations run only in ``make
  formal-topk-deep``, outside CI.
* The selector itself (count, spacing, end markers) and the bitmap are not in
  the heap check. The harness holds its own copy of the selector's rule.
* The reorder buffer is proved to a bound of 16 cycles.
* Dispatch order of the job table is checked in simulation only.
* With the ``walker_hazard`` fault applied, the walker unit test (seed 1)
  still passed, because it never makes an entry in the cycle another job's
  entry clears. Only the proof covers that case.

Quantizer
---------

The quantizer's proofs run in ``make formal`` with the engine's, and alone in
``make formal-kvq`` and ``make formal-kvq-faults``. They cover the page
buffer's landing and completion, the half-slot ring from both of its sides,
and job order through the front end and the writer. Every design runs at its
shipped size except the writer, whose track queue has 4 entries instead of 32
through its existing ``TRACK_DEPTH`` parameter. No parameter was added to the
quantizer's RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 24 22 22 12

   * - Proof
     - Design
     - Size
     - Engine and mode
     - Run time
   * - ``kvq_buffer``
     - ``shr_kvq_buffer``
     - shipped size (8 half-slots of 64 words, 8 end markers), one slot and
       one marker followed
     - smtbmc with bitwuzla, k-induction of depth 6
     - 74 s
   * - ``kvq_reader_ring``
     - ``shr_kvq_reader_issue``
     - shipped size (8 half-slots)
     - abc pdr, unbounded
     - 38 s
   * - ``kvq_quant_ring``
     - ``shr_kvq_quant``
     - shipped size
     - smtbmc with yices, k-induction of depth 10
     - 11 s
   * - ``kvq_frontend_jobs``
     - ``shr_kvq_frontend``, whole
     - shipped size (8 job tags)
     - smtbmc with yices, k-induction of depth 14
     - 92 s
   * - ``kvq_writer_jobs``
     - ``shr_kvq_writer``
     - 4 track entries, other queues shipped
     - smtbmc with yices, k-induction of depth 8
     - 14 s
   * - ``kvq_writer_retire``
     - as ``kvq_writer_jobs``
     - as ``kvq_writer_jobs``
     - smtbmc with yices, k-induction of depth 14
     - 65 s
   * - ``kvq_reader_table``
     - ``shr_kvq_reader_table`` and ``shr_kvq_reader_arb``
     - shipped size (8 jobs, 4 pairs, 5 store entries), tables of 1 to 4
       beats
     - abc bmc3, bounded to 13 cycles
     - 42 s
   * - ``kvq_reader_table_cover``
     - as ``kvq_reader_table``
     - as ``kvq_reader_table``
     - smtbmc with yices, cover to 14 cycles
     - 16 s

Run times are wall-clock seconds of one ``make formal`` with all sixteen
proofs sharing four cores, on a machine with a load average of about 70 on
8 cores, so they are upper figures. That run took 163 seconds in all. The
``kvq_buffer`` time is from a run of that proof alone, after the end markers
moved out of the half-slots. With yices its induction step did not finish in
ten minutes, so it runs on bitwuzla. A quantizer proof that fails, times out
or ends undecided fails the target like any other. The two writer proofs were run again after the retire fix below,
on a lighter machine (65 and 13 seconds).

Page buffer
~~~~~~~~~~~

The harness drives the R channel, the allocations and the drain reads within
the rules of the reader and the quantizer: slots are allocated in ring order
and only when not open, end markers come at any time while fewer than eight
are queued, page beats go only to open halves with at most eight beats for
each burst, and the quantizer reads only slots it has taken.
The buffer's outputs other than the ring head are left open, so the data path
and the macros fall out of the proof. The harness follows one half-slot,
chosen freely and held from reset, and counts the beats of each of its eight
bursts. It proves that:

* every page beat of the slot lands two cycles after its handshake, exactly
  once, at word burst × 8 plus its beat count within the burst, and no other
  write lands in the slot;
* the slot's complete flag rises exactly four cycles after its 64th landing,
  that is once the beat has passed the maximum pipeline, and at no other
  time;
* the ring head is offered in ring order, allocated and complete, and a half
  only with all 64 words landed;
* the slots held are the halves allocated less those handed over, and an end
  marker changes neither;
* the marker queue holds every marker placed and not handed over, never more
  than eight, in ring order;
* a marker is offered only once every half allocated ahead of it has been
  handed over, a half is never offered while the oldest marker is due, and a
  followed marker, chosen freely at its allocation, leaves after the markers
  queued ahead of it with its own job, page and status.

Because the followed slot is any slot, this holds for all eight. For the
induction the harness also ties the buffer's ring pointer, allocated flags,
arrival count, beat counts per ID, pipeline stages, half counts and marker
queue to its model.

Half-slot ring
~~~~~~~~~~~~~~

Each side of the ring has its own proof, which assumes at its ports what the
other proofs show:

* ``kvq_reader_ring`` gets free page records, slot releases and marker
  releases. A release comes only for a held slot, oldest first, and never
  for the half whose bursts are still being issued, and a marker release
  only for a placed marker. It proves that slots are allocated in ring
  order and only while fewer than eight are held, so never before the last
  holder has released the slot, that the slot count is the halves allocated
  less those freed, that each end record places exactly one marker, which
  takes no slot, and never more than eight at once, and that page reads go
  to the half just allocated, bursts 0 to 7 once each, whatever stops the
  job after the allocation.
* ``kvq_quant_ring`` gets a buffer that offers halves in ring order with end
  markers between them, holds an offer until it is taken, offers no more
  than eight unreleased halves and returns each drain read two cycles later.
  The writer's readies are free. It proves that every release names a held
  half, that a marker releases no slot and that every drain read names a
  half taken and not yet released. For the induction the held halves are
  counted as the one waiting, the one draining and the last items of earlier
  halves still in the read pipeline.

Together with ``kvq_buffer``, which shows that only complete halves are
offered, this gives the ring's two rules: a half-slot is never drained before
it is complete, and never allocated again before its drain has ended. The
three units are not run together as one design, so the link between the
proofs rests on the matching assumptions and guarantees above.

Job order
~~~~~~~~~

``kvq_frontend_jobs`` binds a property module into the whole front end, whose
ports are free. Done reports are assumed to come once for each dispatched
job, in dispatch order, and a completion B only for a record already sent,
with at most four records taken by the writer and not answered, each B
returning the tag of the oldest. It proves that a tag is taken only when
free, which is from its record's issue, that jobs are dispatched in take
order once each, that records are issued in take order once each and only
for jobs reported done, that every record sent carries the descriptor index
and tag of its own job, and that the answer pointer names the tag each B
returns. Its depth is 14 because the deliberate fault needs a ninth take,
and ``dv/formal/run.py`` gives it twice the usual time. The pointers, counts and per-tag flags of the job table
are tied to the model for the induction.

``kvq_writer_jobs`` gets a header stream that holds each offer until it is
taken and tags the headers of each job in turn, ending each job with one end
header. Beats and completion records are free, and a B comes only for a burst
whose address has gone out. The harness follows one job end, chosen freely,
and proves that done reports come one for each end header, in tag order, and
that a job's report comes only after the B of every burst formed before its
end header left the header queue. The header, end, address and track queues
are tied to the model for the induction.

The front end's assumption is the writer's guarantee, so completion records
are written in dispatch order, one for each job.

Retirement after a passed mark
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``kvq_writer_retire`` is ``kvq_writer_jobs`` with one more assertion: the head
of the writer's end queue retires in the cycle in which every burst before
its mark is answered. The first version of this proof found a real fault.
Two job ends were taken with the same mark, because the second job formed no
burst (a job that failed validation or read an error in its first half), and
a B arrived in the cycle in which the first job retired. The count then
stepped past the second job's mark, and the writer, which retired an end only
when the count equalled its mark, held that job and every later one until the
count wrapped, or for good once no more writes came. The writer now retires
the head once the wrapping difference between its mark and the count is zero
or negative. Both writer proofs also carry the invariants that made the
induction close: marks never decrease along the queue, and a queued mark is
either ahead of the count or behind it by less than the ends that can still
retire before it.

Block-table queue
~~~~~~~~~~~~~~~~~

``kvq_reader_table`` holds the reader's job queue and pair store,
``shr_kvq_reader_table``, with the AR arbiter in front of it. Its ports are
free except for these rules of the units around it:

* jobs are dispatched at any time, with any tag not held by a job still in
  the queue, either status and 1 to 64 pages;
* every read on ID 65 returns one beat, in AR order and after any delay;
  descriptor and page requests and ``arready`` are free;
* the page sequencer's close is held until the head leaves, and the head
  leaves only with no pair held or read and once it has taken its last pair,
  failed validation or is closing;
* a pair is taken only while it is offered to a head that is running, and
  the head's beat counts the pairs taken.

The harness writes each job's dispatch number (5 bits) into its table
addresses, and the memory returns a read's address as its beat data. A beat
in the store therefore names the job, table and beat index it was read for,
whatever the job's tag. The proof shows, for every run of up to 13 cycles
from reset, that:

* the two reads of a pair leave on consecutive AR handshakes, source first,
  for one beat index of one job, and in the order the table issued them;
* each returning beat is routed to the store entry and the half that its read
  was issued for, and is written there;
* the pair's last beat leaves its entry free when the pair's job has closed
  or is closing, and full otherwise;
* a full entry holds the source and destination beat of one beat index of
  one job still in the queue;
* the pair offered while the head is not closing holds the head job's own
  beats for its current beat index, so never those of an earlier job with
  the same tag;
* no more than four pairs are taken and not answered, and one store entry is
  never held by jobs behind the head.

The two run times in the table are from one ``make formal`` with all
eighteen proofs at a load average of about 20 on 8 cores, which took 146
seconds in all.

The beat response codes are left out (the memory returns OKAY), and so are
the error events. The check is bounded because abc pdr on the same harness was
stopped after about five minutes without a result, and step 14 of the bounded
check alone took more than three minutes. The cover run shows what the bound
reaches: two pairs outstanding at step 10, a third pair taken at step 13, the
last beat of a dropped pair at step 9, a pair taken by the page sequencer at
step 10 and a second head at step 4. A fourth outstanding pair is not reached,
so the four-pair limit and the kept entry are not tested by this proof. Two
faults planted for them (a fifth pair read with four outstanding, and a first
pair of a later job taking the kept entry) passed the proof at a depth of 12
and are not in the fault table. Both properties are checked in simulation only.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Proof
     - Checker
     - Assertions
   * - ``kvq_buffer``
     - ``shr_kvq_buffer_checker``
     - ``a_landing_place``, ``a_landing_once``, ``a_complete_at_last_beat``,
       ``a_complete_means_landed``, ``a_head_in_ring_order``,
       ``a_head_complete``, ``a_slot_count``, ``a_marker_in_ring_order``,
       ``a_half_after_due_marker``, ``a_marker_frees_no_slot``,
       ``a_marker_queue_bound``, ``a_marker_queue_no_overflow``
   * - ``kvq_reader_ring``
     - ``shr_kvq_reader_checker``
     - ``a_alloc_ring_order``, ``a_alloc_free_slot``, ``a_free_in_use``,
       ``a_page_id_once``
   * - ``kvq_quant_ring``
     - ``shr_kvq_quant_checker``, ``shr_kvq_buffer_checker``
     - ``drain_of_held_slot``, ``frees_follow_takes``,
       ``at_most_eight_slots_held``, ``halves_in_ring_order``,
       ``marker_frees_no_slot``, ``ends_follow_markers``,
       ``a_drain_only_handed``
   * - ``kvq_frontend_jobs``
     - ``shr_kvq_frontend_checker``
     - ``record_after_done``, ``record_b_expected``, ``records_counted``,
       ``tag_free_at_take``, ``tag_held_at_issue``, ``tags_counted`` and the
       job-order checks of tags, dispatch, retirement, records and returned
       record tags against the take order
   * - ``kvq_writer_jobs``
     - ``shr_kvq_writer_checker``
     - ``jobs_retire_in_order``, ``done_after_end_header``,
       ``done_after_its_bursts``
   * - ``kvq_reader_table``
     - ``shr_kvq_reader_checker``
     - ``a_table_beat_entry``, ``a_dropped_pair_freed``,
       ``a_full_entry_one_pair``, ``a_pair_of_head_job``, with the existing
       ``a_table_landing``, ``a_table_pair_consecutive``,
       ``a_table_pair_beat``, ``a_table_reads_outstanding`` and
       ``a_entry_kept_for_head``

The retire check has no concurrent form, because it restates the writer's
retire expression over the marks in the end queue.

Deliberate test faults
~~~~~~~~~~~~~~~~~~~~~~

These faults are applied by ``make formal-faults`` (or ``make
formal-kvq-faults``) to a copy of the RTL, as for the engine. They are
deliberate test faults, never applied to the design.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Proof
     - Fault
     - Failing assertion
   * - ``kvq_buffer``
     - An end marker is offered before the halves allocated ahead of it have
       gone
     - Marker offered with halves still ahead of it, step 4
   * - ``kvq_reader_ring``
     - A half-slot is allocated with all eight in use
     - Slot allocated with eight held, step 81
   * - ``kvq_quant_ring``
     - A slot is released when its first word arrives instead of its last
     - Held halves no longer match the drain pipeline, step 8
   * - ``kvq_frontend_jobs``
     - The take allows a ninth job, into the tag of the oldest one
     - Tag taken while not free, step 12
   * - ``kvq_writer_jobs``
     - A job retires without waiting for the bursts ahead of its end
     - Done report before those bursts are answered, step 6
   * - ``kvq_writer_retire``
     - The head retires only when the count equals its mark, the first
       design's fault
     - Head not retired with its mark passed
   * - ``kvq_reader_table``
     - The issue order steps on every beat, so a destination beat lands in the
       next pair's entry
     - Beat routed to another entry, step 8
   * - ``kvq_reader_table``
     - A pair whose job starts to close in the cycle its last beat lands is
       held full
     - Dropped pair not freed, step 9
   * - ``kvq_reader_table``
     - Every held entry counts as the head job's, so a closing head drops a
       pair read for a later job
     - Pair of an open job not held full, step 10
   * - ``kvq_reader_table``
     - A descriptor read goes between the two reads of a pair
     - Second read of a pair not next on the AR channel, step 7

Not covered
~~~~~~~~~~~

* No proof shows progress: that a half completes, a slot is released or a
  job retires. The proofs show only that nothing happens early, twice or out
  of order. The retire fault was a progress fault, found through a safety
  assertion on the end queue.
* The buffer proof leaves out the data path: the half maximum, error flags
  and status, the routing of descriptor and block-table beats and the drain
  data. The buffer's checker covers them in simulation.
* The writer is proved with 4 track entries. The shipped 32 are checked in
  simulation only.
* That the quantizer passes end markers to the writer in job order, which the
  writer proof assumes, is checked in simulation only.
* The block-table queue is proved to a bound of 13 cycles, which reaches
  three pairs taken but not four. The four-pair limit, the kept entry and a
  full store are checked in simulation only. Progress of the queue (that a
  chosen pair is read and offered) is not proved.
* With the fault that holds a pair full when its job starts to close in the
  cycle of its last beat, the top-level tests ``lookahead-close`` (seed 127)
  and ``table-error-reuse`` (seed 133) still passed. Only the proof covers
  that case.

Sampler
-------

The sampler's proofs run in ``make formal`` after the engine's and the
quantizer's, and alone in ``make formal-topp`` and ``make
formal-topp-faults``. They cover job order through the front end, the
reader's bursts, credits, end markers and cuts, the stream buffer's delivery
order, drops and holds, and the bins of one histogram lane. Every design runs
at its shipped size. No parameter was added to the sampler's RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 24 22 22 12

   * - Proof
     - Design
     - Size
     - Engine and mode
     - Run time
   * - ``topp_frontend_jobs``
     - ``shr_topp_frontend``, whole
     - shipped size (4 job tags, 4 records open)
     - smtbmc with yices, k-induction of depth 12
     - 8 s
   * - ``topp_reader``
     - ``shr_topp_reader``, whole
     - shipped size (512 landing beats, 80 side entries, 64 reads)
     - smtbmc with bitwuzla, k-induction of depth 10
     - 32 s
   * - ``topp_buffer``
     - ``shr_topp_buffer`` without its data path
     - shipped size (512 beats, 80 side entries), rows of up to 32 beats
     - smtbmc with bitwuzla, bounded to 14 cycles
     - 45 s
   * - ``topp_buffer_cover``
     - as ``topp_buffer``
     - as ``topp_buffer``
     - smtbmc with yices, cover to 16 cycles
     - 19 s
   * - ``topp_hist_lane``
     - ``shr_topp_hist_lane``
     - shipped size (128 bins, 46-bit sums), one bin watched
     - smtbmc with bitwuzla, k-induction of depth 8
     - 15 s

Run times are wall-clock seconds of one ``make formal-topp`` with the five
proofs sharing four cores, at a load average of about 9 on 8 cores, so they
are upper figures. That run took 44 seconds in all. Each property is written
in its harness as a clocked assertion of one expression, which the proof tool
reads and a simulator runs as it stands. The immediate assertions beside them
are induction aids, proved with the rest.

Job table
~~~~~~~~~

``topp_frontend_jobs`` binds a property module into the whole front end,
whose ports are free, APB and descriptor beats included. The selector is
assumed to report each dispatched job once, in dispatch order, jobs that
failed validation included, and a B response to come only for a record beat
already sent. The tag model is ``shr_jobs_formal_model`` with tags freed at
the record's issue, as for the quantizer. The proof shows that:

* a tag is taken only when free, so only after its previous record was
  issued, and never more than four jobs are between take and record issue;
* jobs are dispatched in take order, each once;
* records are issued in take order, each once, and only for a job whose
  result has arrived;
* the record on W is the last one issued and carries its own job's
  descriptor index;
* each B answers the oldest record sent, and the write tracker returns that
  record's tag.

For the induction the take, dispatch, record and answer pointers, the job
counts, the done flags and the tags held in the write tracker are tied to the
model.

Stream reader
~~~~~~~~~~~~~

``topp_reader`` holds the whole reader. Its ports are free except for these
rules of the units around it:

* a job or descriptor request is held until taken, tags come in turn and a
  tag comes back only after the end marker of its previous job;
* a job that passed validation has a 64-byte-aligned row of 1 to 262,144
  logits that ends at or below 2^40, and a failed job may carry any fields;
* the buffer returns only credits that were taken;
* a cut or skip names a tag that was dispatched, at any time but the cycle
  of its dispatch, so also while the job waits and for a greedy job.

The harness keeps each open job under its tag and follows the entries pushed
for the oldest one. Credits are counted from the side-queue pushes, which
come no later than the AR handshake. The proof shows that:

* every logits AR has at most 8 beats and stays within one 512-byte line;
* the landing beats, side entries and logits reads taken never pass 512, 80
  and 64;
* a burst's entry is pushed exactly in the first cycle of its logits AR, with
  its length, and an end marker with no AR valid;
* every entry belongs to the oldest open job, and a job that failed
  validation issues no burst;
* bursts sweep the passes in order, each sweep from beat 0 with no gap, and
  each burst has the address, length, last flag and mask that its row gives;
* each job gets one end marker with its status, after its last sweep unless
  it was cut or skipped;
* from the second cycle after a cut no burst of the job is pushed, so only the
  burst chosen in the cycle of the cut still issues, and the same holds for
  sample bursts after a skip.

For the induction the waiting and active jobs, the next burst's registers,
the credit counts and room flags, the AR and entry registers and the cut and
skip flags are tied to the model. No run within the depth reaches a credit
limit, since 512 beats take 64 bursts, so the limits rest on the induction.
The skip fault needs 9 steps, which sets the depth.

Stream buffer
~~~~~~~~~~~~~

``topp_buffer`` holds the buffer without its data path. The harness watches
only the tags of delivered beats, leaves the descriptor, error, credit and
idle outputs open, returns zero data and cuts the response flag read from the
store to a free value, so the banks and the response flops fall out of the
proof. The harness plays the reader, the memory and the units that release
holds:

* the entries of one job at a time are pushed after its dispatch: bursts of
  1 to 8 beats that sweep the passes in order from beat 0 over a row of up to
  32 beats, then one end marker;
* logits beats return in push order, each burst's after its push with
  ``rlast`` on its last, with descriptor beats between them;
* holds are released per job in pass order, with either the bin-ready event
  or a skip between the coarse and sample releases;
* cuts, skips and releases name a dispatched tag, never in the cycle of its
  dispatch, and a tag is dispatched again only after its previous end marker
  was delivered.

A shadow queue holds every entry pushed and not yet delivered or passed
over. The proof shows, for every run of up to 14 cycles from reset, that:

* each delivered item is the oldest one in the shadow that is not passed
  over, so beats leave in push order, each once, with their entry's job,
  pass, beat index, first and last flags and mask, and an end marker leaves
  with its job and status after every burst pushed ahead of it;
* only a burst of a cut job or of a skipped job's sample sweep is passed
  over, whole or after some of its beats, and a skipped job's fine sweep
  leaves as the sample pass;
* no beat of a job leaves after the cycle in which its cut reached the
  buffer;
* no beat of pass 2, 3 or 4 leaves before its job's release for that pass.

The cover run ``topp_buffer_cover`` shows what the bound reaches: an end
marker after a cut at step 6, beats of two jobs, a burst passed over after
some of its beats and a fine sweep delivered as the sample pass at step 10,
and a sample sweep delivered after the three before it at step 11.

The check is bounded because the buffer's FIFO and side queue take their
sizes from the package, and at 80 entries an induction would need the whole
side queue tied to the model. A run to 16 cycles took 385 seconds at a load
average of about 20.

Histogram lane
~~~~~~~~~~~~~~

``topp_hist_lane`` holds one lane with its register file model, whose
contents start free since the file is not reset. An update reads the file in
s1, registers the read data in s2, adds in s3 and writes in s4, so the three
updates behind a write take its sum forwarded: one behind from s4 into the
adder, two and three behind from s4 and s5 into the read data register. The
histogram is assumed to keep these rules:

* a level starts only once the updates of the level before have left s2 to
  s4;
* a scan read comes only with no update in s1 to s4 and no level starting;
* a total pass comes with no update in s2 and no scan read in the cycle
  before, since both would load the read data register in the same cycle.

The model's undefined read of a word written on the same edge is taken as a
free value. One bin, chosen freely and held from reset, has a shadow to which
every update is added once as it enters s1, with no forwarding, and which a
level start empties. The proof shows that:

* the word written for every update of the watched bin holds every update of
  the level up to and including it, each once, whether it was forwarded one,
  two or three updates behind or read from the register file;
* a scan read of the watched bin returns its shadow, which is zero before its
  first update of the level, whatever the register file held;
* the lane total is the sum of the level's weights from the cycle after the
  last update, and a total pass returns it as read data with a count of zero.

Because the watched bin is any bin, this holds for all 128. For the induction
the last word written, the file's word and valid bit, the s2 read, the read
data register, the three forward selects, the sum held in s5 and the total's
pending carry are tied to the shadow.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Proof
     - Checker
     - Assertions
   * - ``topp_frontend_jobs``
     - ``shr_topp_frontend_checker``
     - ``tag_free_at_take``, ``tag_held_at_issue``, ``tags_counted``,
       ``record_after_done``, ``job_table_bound``, and the job-order checks of
       dispatch, results, records and B responses against the take order
   * - ``topp_reader``
     - ``shr_topp_reader_checker``
     - ``a_ar_line``, ``a_beats_within_fifo``, ``a_entries_within_queue``,
       ``a_reads_within_limit``, ``a_entry_on_ar``, ``a_ar_has_entry``,
       ``a_entry_beats``, ``a_marker_alone``, ``a_entry_oldest_job``,
       ``a_failed_job_no_reads``, ``a_sweep_order``, ``a_burst_geometry``,
       ``a_burst_mask``, ``a_marker_status``, ``a_marker_after_sweeps``,
       ``a_cut_stops_issue``, ``a_skip_stops_sample``
   * - ``topp_buffer``
     - ``shr_topp_buffer_checker``
     - ``a_delivery``, ``a_delivered_marker``, ``a_delivered_beat``,
       ``a_no_beat_after_cut``, ``a_no_held_beat``
   * - ``topp_hist_lane``
     - ``shr_topp_hist_lane_checker``
     - ``write_matches_shadow``, ``scan_read_matches_shadow``,
       ``total_matches_shadow``, ``total_load_read``, with the environment's
       rules as ``level_starts_empty``, ``no_update_during_scan`` and
       ``total_load_alone``

The checkers' forms are weaker than the proofs' in three places. The reader
checker counts landing beats and reads from the AR handshake rather than the
push, and lets one burst follow the reader's own cut flag rather than the cut
pulse. The buffer checker compares each delivery with the buffer's own take
decision rather than with the push order. In those three points the
stronger forms are checked by the proofs only.

Deliberate test faults
~~~~~~~~~~~~~~~~~~~~~~

These faults are applied by ``make formal-faults`` (or ``make
formal-topp-faults``) to a copy of the RTL, as for the engine. They are
deliberate test faults, never applied to the design. A failing assertion
marked as an aid is an induction aid that fails in the same run before the
property does.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Proof
     - Fault
     - Failing assertion
   * - ``topp_frontend_jobs``
     - The take allows a fifth job, into the tag of the oldest one
     - Tag taken while not free, step 8
   * - ``topp_frontend_jobs``
     - A record is issued before the selector has reported its job
     - Record of a job with no result, step 5
   * - ``topp_reader``
     - The first burst of a row that starts inside a 512-byte line runs up to
       eight beats across the line
     - The active job's first burst against its row (aid), step 4
   * - ``topp_reader``
     - A cut does not stop issue
     - ``a_cut_stops_bursts``, step 6
   * - ``topp_reader``
     - A skip does not stop the sample sweep
     - ``a_skip_stops_sample``, step 9
   * - ``topp_reader``
     - A burst takes no landing beats
     - Free beats against the beats taken (aid), step 5
   * - ``topp_reader``
     - A job that failed validation issues its sweeps
     - The failed active job not at its end marker (aid), step 4
   * - ``topp_buffer``
     - A beat read in the cycle its job's cut arrives still leaves
     - ``a_delivery_in_order`` and ``a_no_beat_after_cut``, step 8
   * - ``topp_buffer``
     - Coarse beats leave without waiting for the max-ready release
     - ``a_hold_released``, step 9
   * - ``topp_buffer``
     - An end marker leaves ahead of bursts pushed before it
     - ``a_delivery_in_order``, step 7
   * - ``topp_buffer``
     - Every beat of a burst carries the burst's first beat index
     - ``a_delivery_in_order``, step 9
   * - ``topp_hist_lane``
     - Back-to-back updates of one bin are not forwarded from s4 into the
       adder
     - ``a_write_once``, step 6
   * - ``topp_hist_lane``
     - An update two behind another of its bin takes the register file's word
       from before that write
     - The two-behind forward select (aid), step 4
   * - ``topp_hist_lane``
     - A bin whose valid bit is clear reads the register file's stale word
     - The read data register in s3 (aid), step 3
   * - ``topp_hist_lane``
     - The first update of a level adds onto its bin's sum from the level
       before
     - The s2 valid bit (aid), step 6
   * - ``topp_hist_lane``
     - The first update of a level is left out of the lane total
     - The total and its carry (aid), step 2

Bounded runs of the same harnesses to 10 cycles with the aids switched off
show the properties themselves failing for six of the seven faults caught by
an aid:

* ``a_line_kept`` and ``a_burst_shape`` at step 6 for the line fault;
* ``a_entry_of_oldest`` and ``a_line_kept`` at step 6 for the failed job;
* ``a_write_once`` at step 7 for the two-behind forward and at step 9 for
  the level start;
* ``a_scan_read_shadow`` at step 4 for the stale word;
* ``a_total_shadow`` at step 4 for the total.

The fault that takes no landing beats passed such a run, because no run that
short fills the FIFO. Only the induction catches it.

Not covered
~~~~~~~~~~~

* No proof shows progress: that a burst issues, a beat or marker is
  delivered, a hold is released or a record is written.
* The buffer is proved to a bound of 14 cycles, with rows of up to 32 beats
  and at most 8 entries outstanding. A full FIFO or side queue is not
  reached. The beat data, response flags, descriptor routing, error events
  and credit returns are left out and checked by the buffer's checker in
  simulation only.
* The reader's descriptor reads are checked only for their ID and length.
  Their order and addresses and the idle flag are checked in simulation only.
* Only one histogram lane is proved. The scan, the sums across lanes, the
  target and the judging of passes 2 and 3 are checked in simulation only,
  and so are the lane proof's rules for a level start and a scan read. Of the
  rule for a total pass, the checkers test only the cycle of the pass itself
  (``total_load_alone``). That no scan read comes in the cycle before it is
  assumed by the proof and checked by no assertion.
* The three-behind forward select of the lane has no planted fault in the
  table.
* The front end's validation, the record fields other than the descriptor
  index, the error capture, the interrupt and the halts are free in the
  job-table proof and are not checked by it.
* The units are proved apart. The buffer proof assumes the entries that the
  reader proof shows it pushes, and the hold order that the lanes, histogram
  and selector keep, which no proof shows.

Formal proofs
=============

We prove with SymbiYosys the properties that simulation reaches least easily:
order and loss in the queues, ownership of reorder-buffer slots and job tags,
the append hazard and the order of the top-k heap. Each proof wraps one module, or a module and its
neighbour, in a harness under ``dv/formal`` whose inputs are free except for
the rules the surrounding units keep. The harness holds a model of what the
specification expects and compares the design with it in immediate
assertions, because the proof tools take no SVA sequences.

``make formal`` runs every proof, four at a time, and prints each proof's
engine, mode, depth and run time. A proof that fails, times out (300 seconds)
or ends undecided fails the target, and so does a cover statement that is not
reached. Reset is held in the first cycle only, so the unbounded proofs cover
every state reachable from reset and the bounded ones every state reachable
within their depth.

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
     - 4 s
   * - ``mul_queue``
     - ``shr_mul_queue``
     - 3 entries of 4 bits
     - smtbmc with yices, k-induction of depth 8
     - 3 s
   * - ``walker_hazard``
     - ``shr_walker_hazard``
     - 4 entries, 3-bit frames
     - abc pdr, unbounded
     - 3 s
   * - ``frontend_jobs``
     - ``shr_frontend``, whole
     - shipped size (4 job tags)
     - smtbmc with yices, k-induction of depth 12
     - 12 s
   * - ``axi_rd_issue``
     - ``shr_axi_rd_issue``
     - 4 slots
     - abc pdr, unbounded
     - 22 s
   * - ``axi_rob``
     - ``shr_axi_rd_issue`` and ``shr_axi_rob``
     - 2 slots, bursts of 1 or 2 beats
     - abc bmc3, bounded to 16 cycles
     - 47 s
   * - ``axi_rob_cover``
     - as ``axi_rob``
     - as ``axi_rob``
     - smtbmc with yices, cover to 16 cycles
     - 11 s
   * - ``topk_levels``
     - three ``shr_topk_level`` stages
     - 7 positions, k of 1 to 7, ranks 0 to 3, pages 0 to 15
     - abc bmc3, bounded to 20 cycles
     - 80 s
   * - ``topk_levels_cover``
     - as ``topk_levels``
     - as ``topk_levels``
     - smtbmc with yices, cover to 20 cycles
     - 13 s

Run times are wall-clock seconds of one ``make formal`` with the ten proofs
sharing four cores while the machine carried other work (load average 33 on
8 cores), so they are upper figures. The whole target took 80 seconds. The
two bounded checks start first because they run longest.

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
strengthening assertions are proved with the rest.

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

The heap's levels are instances of ``shr_topk_level``, one per level. The
harness chains levels 0 to 2 exactly as ``shr_topk_heap`` chains its levels,
giving a heap of 7 positions, and puts the selector's rule in front: a score
fills an open position while fewer than k are kept, else it replaces the root
only when it ranks above it. Scores come at most one per four cycles with
free ranks and ascending pages, and k is chosen once. The check proves, to
20 cycles from reset, that no operation walks past level 2 and that whenever
no operation is in flight:

* no kept entry ranks below the root, and no entry ranks below its parent;
* a freely chosen entry is kept exactly when it has arrived and fewer than k
  arrived entries rank above it, the lower page winning ties;
* the root ranks above every score dropped or evicted so far.

Together these say that the kept set is exactly the k highest. A cover run
(``topk_levels_cover``) reaches a full heap with k of 3 or more that has
dropped or evicted a score within the 20 cycles. A pdr run of an earlier
version of this harness, without the dropped-score assertion, was stopped
after five minutes without a result.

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
     - ``heap_order`` over the flop levels (positions 1 to 127) and
       ``root_above_dropped``, with the existing ``heap_size``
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
   * - ``topk_levels``
     - An insert parks the stronger entry and carries the weaker one down
     - Kept entry ranks below the root, step 9

The faults are listed in ``dv/formal/faults.csv``.

Not covered
-----------

* The heap check covers levels 0 to 2 of ``shr_topk_level``, chained in the
  harness as the heap chains them. ``shr_topk_heap`` itself, the tail with
  levels 6 to 8 and the level-7 RAM are not in it, because the package fixes
  the heap at 256 entries. In simulation ``heap_order`` also leaves out the
  RAM level and the leaf (positions 128 to 256).
* The heap and the reorder buffer are proved to a bound of 20 and 16 cycles.
* Dispatch order of the job table is checked in simulation only.
* With the ``walker_hazard`` fault applied, the walker unit test (seed 1)
  still passed, because it never makes an entry in the cycle another job's
  entry clears. Only the proof covers that case.

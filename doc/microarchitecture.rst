Shrike-ATTN microarchitecture
=============================

The block is seven units on one clock. Every memory read goes through the AXI
engine's reorder buffer and comes back as one ordered stream, and each unit
takes its share of that stream in issue order. Ordering, flow control and
error reporting ride on the stream. The types named here are in ``shr_pkg``.

.. code-block:: text

                 APB            AXI4 manager
                  |                  |
           +------+-----+     +------+------+      +-----------+
   irq <---| front end  |<--->| AXI engine  |<---->|  walker   |<--+
           | regs, jobs |     | ROB, writes |      |           |   |
           +-----+------+     +------+------+      +-----+-----+   |
                 | job table         | query, summary,   | summary |
                 v                   | K, V, end         | writes  |
                                     v                   |         |
                              +-------------+  scores  +-+------+  |
                              | multiply    |--------->| top-k  |--+ scan
                              | array       |          +--------+
                              +--+-------+--+
                          logits |       ^ probabilities
                                 v       |
                              +----------+--+  sums   +---------+
                              |  softmax    |-------->| output  |--> writes
                              +-------------+         +---------+
                                    PV products from the array ^

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Holds
   * - ``shr_frontend``
     - APB registers, descriptor fetch, validation, job table, completion
       ring, interrupt, error capture, clock-enable controller
   * - ``shr_walker``
     - Issue order of every read, forced pages, pass-2 frame queue, page list,
       append read-modify-write and hazard table
   * - ``shr_axi``
     - Read slots and IDs, 32 KB reorder buffer, delivery by class, write
       arbitration, B routing, error events
   * - ``shr_mul_array``
     - Query registers, 128 lanes, adder trees, beat and token reductions
   * - ``shr_topk``
     - Pipelined min-heap, page bitmap, scan
   * - ``shr_softmax``
     - Scale, mask, running maximum, exp2, running sums, probability buffers
   * - ``shr_output``
     - Accumulators, rescale, reciprocal, BF16 rounding, output write

Handshakes
----------

Every channel between units is valid-ready: a transfer happens in a cycle
where both are high, and a valid item is held stable until it is taken. Every
unit output leaves a flop. Report channels (``*_done``, ``*_b``, read error
notices) are one-cycle pulses with no ready.

Read requests and slots
-----------------------

The front end (descriptors) and the walker (everything else) present
``rd_req_t`` requests. The AXI engine takes one request a cycle, assigns the
next slot in ring order and issues AR with ``arid`` = slot. It accepts a
request only when the next slot is free. An end marker (class ``END_ATTEND``
or ``END_APPEND``) takes a slot but issues no burst.

Delivery
--------

Slots are delivered strictly in slot order, one beat a cycle, as ``stream_t``.
A slot is delivered once all its beats are in the buffer. The stream is split
by class:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Classes
     - Consumer
   * - ``DESC``
     - front end
   * - ``BT_PASS1``, ``BT_PASS2``, ``BT_APPEND``, ``APPEND_KEY``,
       ``APPEND_SUMMARY``, ``END_APPEND``
     - walker
   * - ``QUERY``, ``SUMMARY``, ``KEY``, ``VALUE``, ``END_ATTEND``
     - multiply array

Only the consumer of the head beat can stall the stream. The stalls that exist
are V(p) waiting for the probabilities of page p, the output unit holding back
a job's products until the previous job's accumulators are read out or, after
a failed job, until that job's sums have arrived and been discarded, the
walker's merge stage waiting on the write path, and the multiply array's and
softmax unit's double buffers. Each depends only on slots already delivered or
on the write path. The front end and the walker issue a read only when they
have room for all of its data.

Errors on the stream
--------------------

When an R beat answers SLVERR or DECERR, the AXI engine pulses
``axi_walker_rd_error_valid`` with the job (for any class but ``DESC``), marks
the beat with ``error`` and its status code, and records the error in the
front end's capture registers through a one-cycle error event
(``axi_fe_err``), so that a clear works while the AXI engine's clock is
stopped. The walker stops issuing for that job and issues its end marker.
Every consumer drops the rest of a job's data after an error beat.

The AXI engine keeps, per job, the status of the first error beat it has
delivered. When it delivers the job's end marker it sets the marker's
``status`` to that status, or to the walker's own status in the request when
there was none (``ADDRESS_FAULT`` or a page-list write error), and clears the
job's entry. The walker issues an attend job's end marker only after every
page-list B response of the job has returned, so the marker carries a page-list
error and the output unit never writes after one.

Attend data path
----------------

* The multiply array loads the query (class ``QUERY``, ``tag.page`` = head,
  beat = channel group) into its query registers.
* Each summary beat yields per head the beat sum S; eight beats give the page
  bound; the score (``score_t``) goes to the selector with ``last`` on the
  job's last scored page (``tag.last`` of the last summary).
* The selector inserts scores into the heap. After ``last`` it drains the heap
  into the bitmap and scans it in page order, sending ``scan_t`` items to the
  walker, ``last`` on the final one. The walker merges page 0 before and pages
  n − 4 to n − 1 after the scan.
* If the selector receives the job's end marker (``score_t.end_marker``)
  before ``last``, or with no job open as for a full-select job, it clears its
  state and sends one ``scan_t`` with ``none`` and ``last`` set. Every attend
  job thus gets exactly one item with ``last``, in job order, and the walker
  consumes scan items until that item for every attend job, also after an
  error.
* K beats (``tag.part`` = burst, two tokens a burst, beat b of the burst is
  token 2 × part + b / 4, group b mod 4) give one ``logit_t`` per token after
  the four beats. Tokens at or past ``tag.tokens`` are masked: their K beats
  load no operands and their logits carry ``masked``.
* The softmax unit collects a page's 16 logits per head (double-buffered),
  computes the page's shift and probabilities (double-buffered) and offers a
  ``prob_page_t``. The multiply array takes V(p) beats only while the
  probabilities of page p are offered and sets ``mul_softmax_prob_ready`` with
  the page's last V beat.
* Each V beat of an unmasked token gives a ``product_t`` with 128 products
  (32 channels × 4 heads). Lanes of inactive heads never load. A masked token's
  V beats load nothing and give a ``product_t`` with ``skip``. The first
  token's beats of each page carry ``rescale`` and the page's shifts.
* Masked tokens and heads at or past H get probability +0. Inactive heads
  get shift 0 and sum +0.
* The end marker passes through the array to the softmax unit (as a
  ``logit_t`` with ``end_marker``) and to the output unit (as a
  ``product_t`` with ``end_marker``), each in order with the job's data. On
  every end marker the softmax unit sends the job's sums (``sums_t``) to the
  output unit, which takes them when it meets the marker in its product
  stream.
* On a marker with a nonzero status the softmax unit sends the sums of the
  pages completed before it, which the output unit discards. If a page of
  that job is still offered to the array, the softmax unit withdraws it
  (``softmax_mul_prob_valid`` falls without ready). This is the one exception
  to the valid-ready rule. From the job's first error beat, or its end marker
  with a nonzero status, until the next job with that tag starts, the array
  also takes and discards any page offered for the job. Either way the page
  leaves the offer and later jobs cannot stall behind it.
* On a marker with status 0 the output unit forms the reciprocals, writes the
  output and reports ``done`` after the last B response, with the write status
  if one failed. On a nonzero status it reports ``done`` at once.

Append data path
----------------

The walker takes the block-table beat, the key row and the summary from the
stream, merges into a 512-byte buffer and writes the summary once the job's
end marker arrives with status 0. It reports ``done`` on the write's B
response. A marker with a nonzero status frees the hazard entry and reports
``done`` at once.

Job table and completion
------------------------

The front end validates each descriptor, gives the job a tag (0 to 3, in
order) and holds its fields in ``fe_all_job_params[tag]`` until the job's
record is written. It dispatches valid jobs to the walker in order; invalid
jobs never reach the walker and complete in order with their status. Attend
jobs report ``done`` from the output unit and append jobs from the walker. The
front end writes the records in job order after each job's ``done``.

Clock enables
-------------

The front end drives one clock enable per gated unit. All enables rise when a
descriptor is posted and fall when no job is in flight, no descriptor is posted,
being fetched or held, and the AXI engine reports no outstanding read, W beat or
B response (``axi_fe_busy`` low). The front end waits two cycles after raising
the enables before it issues a read.

Page walker
===========

The page walker decides the order of every read the block makes after the
descriptor. It takes jobs one at a time from the front end, in dispatch order,
and issues all of a job's reads, ending with its end marker, before it looks
at the next job. Its own share of the ordered stream is the block table, the
append key and summary, and the append end marker. The walker never holds the
stream except in the append merge, and it issues a read only when it has room
for all of that read's data.

Structure
---------

The top module, ``shr_walker``, holds the job state machine, the routing of
stream beats and selector items, the pass-2 page producer with its K and V
order, the append frame and the pass windows. The rest is placed in
submodules, which take the state as decoded enables from the top module.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contains
   * - ``shr_walker_issue``
     - Read scheduler and the request register behind ``walker_axi_rd_req``
   * - ``shr_walker_pass1``
     - Pass-1 block-table group reads, the eight-beat buffer and the page
       fetch into the address pipeline
   * - ``shr_walker_frame_addr``
     - Frame address pipeline and its fault check
   * - ``shr_walker_frame_queue``
     - Pass-2 frame queue
   * - ``shr_walker_hazard``
     - Hazard table and its two lookups, for pass-1 and append summaries
   * - ``shr_walker_page_list``
     - Selected-page list and its B responses
   * - ``shr_walker_merge``
     - Append merge, summary write and done reports
   * - ``shr_walker_skid``
     - Two-entry buffers on the stream and selector inputs

Issue scheduler
---------------

One request register feeds ``walker_axi_rd_req``. Each cycle the job's state
machine offers at most one candidate, and the register loads it when it is
empty or being taken. The states follow the job's read order:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Reads
   * - Query
     - One 4-beat burst per head at ``QUERY + 256h``, ``tag.page`` and
       ``tag.part`` equal to the head
   * - Pass 1
     - Block-table groups, then one summary read per scored page
   * - Pass 2
     - Block-table beats for the frame queue, then K and V bursts
   * - Append
     - Block-table beat, key row, summary when the slot is not 0
   * - Drain
     - Nothing. Waits for every page-list B response
   * - End
     - The end marker, with the walker's own status

Inside pass 1 a block-table group goes before a summary read, and inside
pass 2 a block-table beat goes before a K or V burst. A job takes three
cycles of dispatch and set-up before its first read.

Each candidate read forms its address with an adder of its own, and the
state only drives the final select. We keep the adders apart on purpose,
because a single adder behind a state-driven operand select puts the state
decode in front of the 40-bit carry chain, which is then the walker's
longest path.

Frame addresses come from one shared pipeline of three stages. The first
stage registers the frame number, the second forms 17 × frame in 512-byte
units as ``(frame << 4) + frame``, and the third adds the pool and, with a
second adder on ``POOL + 17`` units, flags a fault when the frame's end passes
2^40. No multiplier is involved.

Pass 1
------

The block table is read in groups of four beats aligned to four beats, and
the last group is trimmed at beat floor((n − 5) / 16). ``tag.page`` is the
first page of the group and ``tag.part`` the group number modulo 8. The
buffer is 4,096 bits of flops, eight beats as two groups, addressed by bits
6 to 0 of the page. Group g + 1 is issued once every page of group g − 1 has
been taken into the address pipeline, so one group is always ahead. Each beat
of the buffer has a valid flag, set when the beat arrives and cleared when
its last page leaves.

Summary reads go out in page order from the pipeline's output, each one held
while its frame matches the hazard table. ``tag.tokens`` is 16 and
``tag.last`` marks page n − 5.

Pass 2 and the frame queue
--------------------------

A page producer merges page 0, the selector's pages and pages n − 4 to n − 1,
or counts 0 to n − 1 for a job that selects every page. It drops a selector
item with ``none``. Each produced page takes a frame-queue entry. A page whose
block-table beat differs from the previous page's issues a 1-beat read in the
same cycle, and the entry waits for that beat. A page on the same beat takes
its frame from the beat if it has arrived (the walker keeps the last beat) or
waits for it.

The queue has eight entries with four pointers: allocation, conversion
through the address pipeline, K issue and V issue. An entry is freed when its
V bursts are issued. At most two entries are held between K and V, so up to
six pages of block-table lookahead are in flight. When a beat arrives, every
entry waiting on it takes its frame in the same cycle.

The K and V sides read registered copies of the entries at their pointers,
and the K side's valid flag and its lead over V are registers too, so the
read request starts at flops. A copy reloads when its pointer moves and on
every conversion write, with a write to its own slot taken in the same cycle.
The copies add no cycle to the issue order.

K and V follow K(0), K(1), V(0), K(2), V(1) and so on. V goes next when K is
two pages ahead of V or when the last page's K is out. An address fault is
raised when the K of the faulting page is next, so the reads before it
(including lookahead block-table reads of later pages) stay issued.

Page list
---------

When the job asks for it, produced pages are packed 32 to a beat in a beat
that starts as all ones, and each full beat, or the beat with the last page,
is written as a 1-beat burst at ``PAGE_LIST + 64b``. The page producer waits
while a full beat is still waiting for the write path. The walker counts
outstanding B responses and keeps the status of the first failure. A failure
stops the job's reads, and the end marker waits until every B has returned.

Append and the hazard table
---------------------------

An append reads the block-table beat holding its entry, waits for it, forms
the frame address, then issues the key row and, for a slot other than 0, the
summary. The end marker follows at once, so the next job's first read can go
out a few cycles after the append's last data read.

The hazard table has one entry per job tag, holding the frame address, so it
can never hold more than four. An append makes its entry when its key read
is issued. Every summary read, of pass 1 or of an append, waits while its
frame matches an entry of another job. The append's own entry is left out of
its own check. The entry is cleared on the summary write's B response, or
on the append's end marker when the marker's status is not zero.

The merge takes beats in stream order. A key beat writes min = max = key for
its 32 channels into two summary beats of the 512-byte buffer, after
``bf16_min(key, key)`` has flushed subnormals and made NaNs canonical. A
summary beat replaces its buffer beat with ``bf16_min`` and ``bf16_max`` of
the old summary and the key. An end marker with status 0 starts the 8-beat
write at the frame's summary, and a queue of job tags matches the B responses
to their appends. The done report carries ``write_status(WCLIENT_SUMMARY,
resp)`` on a failed B, or the marker's status when that is not zero. The
merge holds the stream only while the buffer drains into the write path, or
for one cycle when an error marker meets a B response on the done port.

Errors
------

A read error notice, or an error beat on the walker's stream, for the job
being issued stops its reads. So do an address fault and a page-list write
failure. The walker then drains its page-list writes and issues the end
marker. The marker carries ``ADDRESS_FAULT`` or the page-list status,
whichever came first, and otherwise 0, since the AXI engine fills in read
errors. Beats and selector items of any job that is no longer being issued
are dropped.

Selector items carry only the job tag, and the front end gives a tag to a new
job as soon as the old job's record is written. A job that fails early in
pass 2 can have its record written while the selector is still scanning its
pages, so a later job with the same tag may already be issuing. We therefore
count the open selection streams in ``scan_open_q``. Every attend job opens one
when it is set up, and its one item with ``last`` closes it, taken or dropped.
That item is the job's last selected page or the selector's abort item, which
a full-select job also gets (Top-k selector, section End markers). The live
job takes items only while its own stream is the only one open, and items of
earlier streams are dropped whatever their tag. At most 12 streams can be
open, one for each of:

* the four tags,
* the five entries of the multiply array's score queue, each of which can hold
  the end marker of a job whose tag is already free,
* the selector's own job, with its output flop,
* the two entries of the scan input buffer.

Decisions left open by the specification
----------------------------------------

* Tag fields outside the specification: ``tag.page`` and ``tag.part`` are the
  head on query reads, and the group's first page and group number on pass-1
  block-table reads. ``tag.tokens`` is 16 on summary reads and 0 on every
  read other than K and V.
* The address fault is detected where the frame is first needed: before the
  page's summary read in pass 1, before its first K burst in pass 2 and before
  the key read of an append, which then makes no hazard entry.
* A slot-0 append does not wait on the hazard table, because it reads no
  summary. Its write is ordered behind earlier summary writes by the single
  write ID.
* ``walker_fe_pass1`` is high from the cycle after the first pass-1 read is
  taken until the selector's last item is taken, or until the end marker is
  taken when the job fails first. ``walker_fe_pass2`` is high from the cycle
  after the first pass-2 read is taken until the last V burst, or the end
  marker of a failed job, is taken.
* Once the job is marked failed (``abort_q``, set one cycle after an error
  notice, an error beat or an address fault, and two cycles after a failed
  page-list B response), no page is added to the page list, the beat being
  filled is dropped whether it is full or not, and no beat moves to the write
  port. A beat already presented on the write port stays there until the
  write path takes it, so it is written, and the end marker waits for its B
  response.

Unit test
---------

``make test-walker`` generates its cases and expected results with
``dv/unit/walker/gen_walker_vectors.py`` from the interface specification (the
BF16 merge uses the shared arithmetic reference), and runs the testbench,
which plays the front end, the AXI engine (reads taken with random ready, 150
to 300 cycles of latency, in-order delivery, error notices and B responses),
and the selector. As in the block, a failed attend frees its tag when its end
marker is delivered, even while the selector is still sending its items. It
checks the exact read sequence of every job (block-table reads as their own
sequence, since their place among the others is not specified, and a prefix
where a read fails), the end markers, the page list, the summary writes and
the done reports. The assertions of ``dv/checkers/shr_walker_checker.sv`` are
bound in.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measured by ``make test-walker`` (seed 1)
     - Figure
   * - Spacing of 17 independent appends, block-table read to block-table
       read
     - 204 to 557 cycles, mean 288
   * - K and V beats of the 14-page job with every selected page on a new
       line, against its pass-2 window
     - 1,792 beats in 2,490 cycles

The longest append gap is the first, whose block-table beat waits in the
stream behind the K and V of the attend before it. The pass-2 window includes
the wait for the selector and the first block-table round trip, and the
testbench's stream stalls one cycle in ten, so the second figure is not the
standard job's pass-2 rate.

The cases are small attends with every page selected (n = 1, 3, k + 5 and 40),
pass-1 attends (n = k + 6, 150 pages over three block-table groups with every
selected page on a new block-table line, 300 pages), a chain of appends to
slots 0 to 6 of one frame with attends on that frame between them, a slot-0
append followed at once by an attend on its frame, 17 independent appends,
address faults in pass 1, pass 2 and an append (with frames ending exactly at
2^40, which must not fault), read errors on a summary, a pass-1 and a pass-2
block-table read, a V burst, an append key, an append summary and an append
block-table beat, page-list and summary write errors, a page-list B that
returns 1,000 cycles late, 16 random attends and appends, and a pass-1 attend
that fails at its first K burst while the selector still has most of its 256
pages to send (the testbench sends them at a quarter of its usual rate),
followed by four jobs of which the last takes its tag. Summary B responses of
the first hazard cases are held back 1,500 cycles so that the stall is certain
to happen. A second run starts the walker's flops from random values.

Deliberate test bugs
--------------------

``make mutants-walker`` applies each of these deliberate test bugs to a copy
of the walker RTL under the build folder and runs the unit test on it. It
fails if any copy passes, or if a run ends without its result line. It is
not part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Name
     - Bug
     - Caught by
   * - ``hazard_append``
     - Append summary read ignores the hazard table
     - Hazard check, assertion
   * - ``hazard_attend``
     - Pass-1 summary read ignores the hazard table
     - Hazard check, assertion
   * - ``no_trim``
     - Last pass-1 block-table burst not trimmed
     - Read outside the table
   * - ``no_list_wait``
     - End marker does not wait for page-list B responses
     - End-marker order check
   * - ``kv_order``
     - V(p) issued right after K(p)
     - Read sequence
   * - ``merge_swap``
     - Merged min and max swapped
     - Summary data
   * - ``fault_edge``
     - A frame ending exactly at 2^40 faults
     - Read sequence, end status
   * - ``list_pad``
     - Page-list beat padded with 0
     - Page-list data
   * - ``error_clear``
     - A failed append keeps its hazard entry
     - Cycle watchdog
   * - ``small_queue``
     - Frame queue of four entries
     - Lookahead check
   * - ``no_error_abort``
     - Read errors do not stop the job
     - Cycle watchdog

Test plan
=========

The engine is verified at two levels. Unit testbenches exercise the reorder
buffer, the heap, the arithmetic and the other units at their own ports, and
bound checkers carry each unit's handshake and invariant assertions into every
run. The top-level testbench drives the whole block through AXI4 and APB4 and
compares everything it writes with a transaction-level reference model written
from the interface specification. That model is checked in turn by an
independent NumPy implementation on fixed cases.

Every top-level test is a make target with a fixed seed (listed in the
verification README). A check below that names a monitor or the scoreboard runs
in every top-level test.

Reference model
---------------

The model follows the Arithmetic section of the interface specification
operator by operator and in the same tree orders. For each descriptor it
predicts the completion record, the output bytes, the page list, the summary
after an append, the set and order of reads, and float64 attention over the
selected pages. ``make check-model`` recomputes its cases in NumPy and
compares pass-1 scores, selection, running sums and outputs bit for bit, plus
4,000 vectors per operator and the append merge.

Requirements
------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Requirement
     - Test or check
     - Cover points
   * - Standard job completes in at most 115,000 cycles from doorbell to
       completion record (measured to the record's B response)
     - ``top-standard``
     - ``attend_pass1``, ``topk_256``, ``heads_4``
   * - Valid read beats on at least 90% of pass-1 cycles (first to last
       summary R beat) and 85% of pass-2 cycles (first to last K or V R beat)
     - ``top-standard``, counted at the R port
     -
   * - Bytes read within 1% of summaries, selected pages and block-table
       entries
     - ``top-standard``, all AR bytes from doorbell to completion
     -
   * - Selection equals the model
     - Scoreboard: pass-2 K and V bursts and the page list against the
       model's selection, in every attend
     - ``tie_at_selection_edge``, ``nan_score``
   * - 99.5% of outputs within 1 BF16 ulp of float64 attention, none beyond
       4, misses printed
     - Scoreboard accuracy measure; target checked in ``top-standard``,
       reported in every test
     -
   * - Operand registers enabled on at most 2% more cycles than valid beats,
       no flop outside the front end enabled while idle
     - ``top-standard`` counts the edges on which the multiply array loads
       lane operands against the QUERY, SUMMARY, KEY and VALUE beats it takes,
       both as its bound checker sees them; the power monitor counts unit
       clock edges while idle in every test
     -
   * - Unit clocks run while a descriptor is posted with ``ENABLE`` set, a job
       is in flight or AXI traffic is outstanding, and stop otherwise;
       ``STATUS.ASLEEP``
     - ``top-power``; power monitor in every test
     - ``doorbell_during_completion``
   * - Every read burst returns exactly once, IDs not reused while
       outstanding
     - AXI monitor in every test
     - ``r_bursts_reordered``, ``r_beats_interleaved``, ``rready_low``
   * - Pass 2 reads each selected page once and no other page
     - Scoreboard read attribution in every attend
     - ``selected_pages_on_new_lines``
   * - The selected set is exactly the k highest scores
     - Scoreboard, and ``make check-model`` for the model's own ranking
     - ``tie_at_selection_edge``, ``nan_score``
   * - Context shorter than k plus the forced pages
     - ``top-short-context``, ``top-random``, ``top-random-mix-*``
     - ``attend_full_select``
   * - A last page holding one valid token
     - ``top-one-token``, ``top-random-mix-*``
     - ``last_page_one_token``
   * - All scores equal
     - ``top-equal-scores``, ``top-random-mix-*``
     - ``tie_at_selection_edge``
   * - An append followed at once by an attend on the same page
     - ``top-append``, ``top-random-mix-*``
     - ``append_slot_0``, ``append_slot_nonzero``,
       ``append_then_read_same_frame``
   * - SLVERR mid-pass ends the job with an error status and no output
     - ``top-errors``, ``top-read-errors``, ``top-random-mix-*``
     - ``read_error_pass1``, ``read_error_pass2``, ``read_slverr``,
       ``read_decerr``
   * - Negative query channels
     - ``top-negative-query``, ``top-random-mix-*``
     - ``negative_query``
   * - Backpressure on every channel
     - ``top-random``, ``top-random-mix-*`` (a stall rate of its own on each
       channel)
     - ``ar_stalled``, ``aw_stalled``, ``w_stalled``, ``rready_low``
   * - Reset in mid-traffic and an access in the first cycle after it ends
     - ``top-reset`` (reset in pass 1, and reset with reads outstanding and a
       W burst half sent, each followed by an access in the first cycle and a
       full job; accesses started while ``rst_n`` is low); outputs in and
       after reset checked by the AXI and power monitors in every test
     - ``reset_mid_traffic``
   * - Random initial state
     - ``top-random-start``: ``rst_n`` rises at time zero and falls one step
       later, and the outputs are checked on the last edge of the reset hold
       and on every edge after it
     -
   * - Descriptor validation and status codes
     - ``top-errors``, ``top-validation``, ``top-read-errors``,
       ``top-write-errors``, ``top-address-fault``
     - ``validation_error``, ``address_fault``, ``write_error_output``,
       ``write_error_page_list``
   * - Fatal halts on a descriptor read error and a completion write error,
       and the resume
     - ``top-fatal``, ``top-fatal-halt`` (``top-fatal-sleep``, on the
       known-issue list, for the unit clock stop after the first halt of
       ``top-fatal``)
     -
   * - Register access rules, counters
     - ``top-registers``
     -
   * - Completion ring full: dispatch waits and nothing is overwritten
     - ``top-ring-full``, ``top-comp-ring``
     -
   * - Completion records in job order, interrupt causes
     - Scoreboard and interrupt monitor in every test; ``IRQ_STATUS`` read
       at the end
     - ``irq_flag``, ``jobs_overlapping``
   * - AXI rules (INCR, 64-byte beats, 1 to 8 beats, no 512-byte crossing,
       write ID 0, full strobes, W bursts in AW order with ``wlast`` on each
       AW's last beat, W allowed ahead of its AW,
       ``bready`` low from reset until the unit clocks first run and high
       from then on)
     - AXI monitor in every test; ``top-append-random`` and
       ``top-append-hazard`` hold ``awready`` low for up to 40 cycles
     - ``w_ahead_of_aw``

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Finding
     - Top-level test or check
     - Cover points
   * - 1: slot-0 append made no hazard entry
     - ``top-append``, ``top-append-hazard``, ``top-append-fill``; the
       monitor flags any read that overlaps a write awaiting its B
     - ``append_then_read_same_frame``
   * - 2: failed append left its hazard entry
     - ``top-errors``, ``top-append-read-error`` (key and summary read
       errors, then appends and attends on the same frames)
     - ``read_error_append``
   * - 3: pass-2 lookahead with a one-line store
     - ``top-new-line``; ``top-standard`` pass-2 rate
     - ``selected_pages_on_new_lines``
   * - 4: masked V multiplied by zero probability
     - ``top-one-token``
     - ``last_page_one_token``
   * - 5: reset with reads and a write outstanding
     - ``top-reset`` (reads outstanding and a W burst half sent)
     - ``reset_mid_traffic``
   * - 6: units gated with a read in flight
     - ``top-power`` (second doorbell swept from two edges before the
       completion AW to four edges after its B), ``top-back-to-back``; the
       power monitor flags a stopped unit clock with AXI traffic outstanding
     - ``doorbell_during_completion``
   * - 10: pass-1 block-table burst past the table
     - ``top-errors`` (DECERR past the last needed beat), ``top-table-end``
     -
   * - 11 and R2-1: page-list write error did not stop the output
     - ``top-errors``, ``top-review-late-list``; scoreboard checks every
       page-list B before the output
     - ``write_error_page_list``
   * - 13: appends could not pipeline
     - ``top-append-spacing`` prints the spacing of block-table reads
     -
   * - R2-2: failed slot-0 append retried alone
     - ``top-append``, ``top-review-retry`` (retry from slot 0 up and from
       slot 2 up, summary checked against the keys)
     - ``read_error_append``
   * - R2-3: fatal halt with jobs in flight
     - ``top-review-fatal-drain``, ``top-fatal-halt``
     -

Findings 7, 8, 9 and 12 are covered by unit tests and the read-stream model,
as the design review lists.

Clock gating
------------

The power monitor is bound to the top in every test. It counts the rising
edges of each unit clock and follows the ports: reads, W bursts and B
responses outstanding, and the descriptors posted through ``DESC_TAIL`` whose
completion record has not been answered. The Power section gives no latency,
so the monitor applies these rules:

* Every unit clock ticks on every edge from the second edge after the
  register write that posts a descriptor with ``ENABLE`` set (or sets
  ``ENABLE`` with one posted) until that job's record is answered. A fatal
  halt suspends the rule until ``ENABLE`` is written after the unit clocks
  have stopped.
* After a fatal halt the posted descriptors no longer hold the clocks. The
  first edge without a unit clock edge after the halt began must come no
  later than the third edge after the last R beat or B, counted from that
  edge as edge 0. The monitor prints the measured edge of every halt and
  fails a later one. Once ``STATUS`` has read ``HALTED`` = 1, a unit clock
  edge from edge 3 on fails even if the clocks never stop.
* One halt has a wider bound in one test. After a descriptor read error
  with no job in flight, when the failing R beat is the last transfer, the
  unit clocks stop on edge 7, which the README lists as a known issue.
  ``top-fatal`` allows edge 7 for its first halt, which is this case, and no
  later edge. Its other halt and every other rule are checked as above.
  ``top-fatal-sleep`` runs the same halt under the bound of 3 and stays on
  the known-issue list until the design meets it.
* The unit clocks tick together, and none stops while a read, W beat or B
  response is outstanding or a valid is high on AR, AW or W.
* No unit clock ticks from the third edge after the one that ends the last
  open job or outstanding transfer (a B or the last R beat), once a halt has
  drained, and from the third edge of reset. These are the idle edges that
  ``top-standard`` reports.
* A ``STATUS`` read with ``ASLEEP`` = 1 allows no unit clock edge from its
  access edge until the next write of ``DESC_TAIL`` or ``CTRL``, and a read
  with ``ASLEEP`` = 0 needs one on the edge before, at or after it.
* Every valid and ready output, ``pready``, ``pslverr`` and ``irq`` are low
  100 ps after ``rst_n`` falls and at every falling clock edge until the
  third rising edge after ``rst_n`` rises.

Cover points
------------

The cover points are covergroups of the testbench, sampled by the scoreboard,
the AXI monitor and the environment in every top-level test. Beside each
covergroup the testbench keeps its own hit count per bin, because Verilator
returns 0 from ``get_coverage()`` and ignores ``binsof``. Every test prints
each bin's hits and goal after its accuracy line. A goal holds over the whole
suite, not per test. ``make cover-points`` (the last step of ``make test``)
sums the counts of the simulator's logs and ``make coverage`` those of the
Verilator runs. Either fails when a bin is below its goal, when a log holds
no counts, or when two logs disagree on the bins or goals.

Points drawn from the model's view of a job are sampled when the job is rung.
An attend is sampled only when it passes validation, and ``n`` is its page
count.

.. list-table::
   :header-rows: 1
   :widths: 18 40 30 12

   * - Cover point
     - Sampled
     - Bins
     - Goal per bin
   * - ``attend``: heads × k × length
     - Each attend
     - H = 1 to 4; k = 1, 2 to 255, 256; length n ≤ k + 5 (full
       selection), k + 5 < n < 1,024, n ≥ 1,024 pages (36 bins)
     - 1
   * - ``last_page``
     - Each attend
     - Valid tokens on the last page, 1 to 16
     - 1
   * - ``error``: response × phase
     - Each job that ends with a read or write error
     - SLVERR, DECERR × pass 1 (read classes 1, 4, 5), pass 2 (2, 6, 7),
       append (3, 8, 9), write (points 1 to 3)
     - 1
   * - ``append``: slot × held
     - Each append that succeeds, at the end of the test or at a reset
     - Slot 0 or a later slot × held or not. An append holds a read back
       when a later append to the same frame took its block-table beat before
       this append's summary write was answered, so its summary read waited
       for that response
     - 2
   * - ``traffic``: profile × stream
     - Each read burst at its AR and each write burst once its data is
       complete, when the scoreboard places it
     - The memory's profile (none, random stalls, stalls with interleaved R
       beats, ``awready`` held for runs of cycles) × descriptor reads,
       pass-1 reads (block table, query, summaries), pass-2 reads (block
       table, K, V), append reads, data writes, completion writes
     - 8
   * - ``event``
     - Each event of the table below
     - One bin per event
     - 1

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Counted when
   * - ``attend_pass1``, ``attend_full_select``
     - An attend runs pass 1, or selects every page because n ≤ k + 5
   * - ``heads_1`` to ``heads_4``, ``topk_1``, ``topk_256``
     - An attend has that H, or k at its limits
   * - ``last_page_one_token``, ``last_page_full``
     - The last page holds 1 or 16 valid tokens
   * - ``page_list``, ``irq_flag``
     - The descriptor asks for the page list or the interrupt
   * - ``nan_score``
     - A scored page has a NaN score
   * - ``tie_at_selection_edge``
     - A page left out scores the same as the weakest selected page
   * - ``negative_query``
     - Every query channel of the job is negative
   * - ``selected_pages_on_new_lines``
     - Every scanned page sits on a block-table line of its own
   * - ``append_slot_0``, ``append_slot_nonzero``
     - An append succeeds at slot 0, or at a later slot
   * - ``append_then_read_same_frame``
     - A summary read is issued while an earlier append to that frame is
       incomplete
   * - ``validation_error``, ``address_fault``
     - A job ends with a validation status or ``ADDRESS_FAULT``
   * - ``read_error_pass1``, ``read_error_pass2``, ``read_error_append``
     - A job ends with a read error of that phase, by read class as in the
       ``error`` point
   * - ``read_slverr``, ``read_decerr``
     - A job ends with a read error of that response
   * - ``write_error_output``, ``write_error_page_list``
     - A job ends with that write error
   * - ``r_beats_interleaved``, ``r_bursts_reordered``
     - An R beat arrives while another burst is part-way, or a burst
       completes ahead of an older one
   * - ``rready_low``, ``ar_stalled``, ``aw_stalled``, ``w_stalled``
     - A valid waits for ready on that channel
   * - ``w_ahead_of_aw``
     - A W beat is accepted before its AW
   * - ``jobs_overlapping``
     - A job reads before the previous job's completion
   * - ``doorbell_during_completion``
     - A doorbell is written while a completion write awaits its B
   * - ``reset_mid_traffic``
     - Reset is asserted with reads outstanding

``top-cover-shapes`` fills the ``attend`` cross for k = 1, k = 9 and the
full selection of k = 256, every ``last_page`` bin and every ``traffic``
profile, with three appends to one page and an attend in each batch.
``top-cover-wide`` runs k = 256 over 263 to 265 and 1,025 to 1,027 pages for
one to three heads. For four heads the standard job and ``top-limits`` fill
those bins.

The table below gives the bins that met their goal over the whole suite, and
the fewest hits of any bin of the point in the simulator's run.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Cover point
     - Bins
     - Met, ``make cover-points``
     - Met, ``make coverage``
     - Fewest hits
   * - ``attend``
     - 36
     - 36
     - 36
     - 1
   * - ``last_page``
     - 16
     - 16
     - 16
     - 5
   * - ``error``
     - 8
     - 8
     - 8
     - 3
   * - ``append``
     - 4
     - 4
     - 4
     - 17
   * - ``traffic``
     - 24
     - 24
     - 24
     - 8
   * - ``event``
     - 38
     - 38
     - 38
     - 2

Appends and review cases
------------------------

These tests predict every record, summary and output with the reference
model. Where a test depends on a summary, it also checks the intent against a
second model run that has not seen the appends, and reads the summary that the
design wrote back from memory and compares it with the bounds of the keys.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Cases and checks
   * - ``top-append-hazard``
     - Append slot 0, append slot 1 and an attend on one page, rung together,
       four times (write latency 20 and 300, then backpressure, interleaved
       R beats and long ``awready`` stalls). The keys and a negative query
       make the page rank first only when the attend sees both keys
   * - ``top-append-read-error``
     - A failing key read with an append and an attend of the same frame
       behind it, a failing summary read on a forced page with a slot-0
       append and an attend behind it, and a failing summary read on a scored
       page. Then appends to all three frames and an attend must complete
   * - ``top-append-fill``
     - Slots 0 to 15 on two pages, interleaved, then an attend with k = 2.
       One page starts with a summary that selects it and gets small keys,
       the other starts with a zero summary and gets large keys, so the
       selection swaps only with the new summaries
   * - ``top-append-random``
     - Ten batches of 3 to 12 appends and attends over four shared pages of
       two contexts, with stalls on every channel, interleaved R beats,
       ``awready`` held low for up to 40 cycles, read latency 20 to 300 and
       an occasional failing key read
   * - ``top-append-spacing``
     - 24 appends to different pages against the 300-cycle memory. Prints
       the cycles between consecutive block-table reads at the AR port. The
       specification sets no rate, so the figure is not checked
   * - ``top-review-late-list``
     - L = 16 and L = 80 with the page list, whose B comes 1,000 cycles late
       with SLVERR and DECERR: status 0x33 and 0x43, no output line in
       memory, capture of the page-list write. Then a late OKAY holds the
       output of a pass-1 job back, and a job behind it runs
   * - ``top-review-retry``
     - Slot 0 fails with slot 1 in flight, and slot 2 fails after slots 0 and
       1 landed with slot 3 in flight. Each is reissued from the failed slot
       up, and the final summary must equal the bounds of every key
   * - ``top-review-fatal-drain``
     - A completion write error whose B comes 1,000 cycles late, with five
       attends behind it. ``DESC_HEAD`` read before the B names the jobs
       taken. Those write their records while ``FATAL``, ``HALTED`` and a
       cleared ``ENABLE`` must not show, the descriptors not taken issue no
       read, and the halt state follows (``FATAL`` alone in ``IRQ_STATUS``,
       as the failed record had the ``IRQ`` flag, ``FATAL_INFO``,
       ``DESC_HEAD``, ``COMP_TAIL`` counting the failed slot, the capture).
       Clear, re-enable, and the rest and one more job run

The specification leaves some points open, and these tests take the strict
reading:

* A W beat may be accepted ahead of its AW, as AXI4 allows. The monitor
  holds such beats until their AW and pairs bursts with AWs in order.
* The unit clocks can first run only after a descriptor is posted with
  ``ENABLE`` set, so ``bready`` must stay low until then. Once it is high it
  must not fall before the next reset, and a ``STATUS`` read with
  ``ASLEEP`` = 0 needs ``bready`` high.

A failing job stops issuing at a point the model cannot know, so the
scoreboard moves a read from a failing job to the next job when both expect
that address and the next job would otherwise miss it. A later job that skips
such a read is therefore not flagged.

Constrained-random tests
------------------------

The random tests draw every job from classes with ``rand`` fields and named
constraint blocks, one ``randomize()`` per job and one per batch for the
memory. K, V, summaries and the query stay on the seeded generator of the
stimulus package, because ``randomize()`` is slow. Each class object is
seeded from that generator, so a test's seed fixes its whole run. Every job
is checked by the scoreboard against the reference model as in the directed
tests.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Class
     - Constraint block
     - Draws
   * - ``shr_job_item``
     - ``c_opcode``
     - Attend or append (two to one), or attend only where the test says so
   * -
     - ``c_heads``, ``c_topk``
     - H = 1 to 4. k = 1 to 256, mostly small, with k = 256 one time in
       twenty, and no more than the test's limit
   * -
     - ``c_length_class``, ``c_pages``, ``c_last_tokens``
     - One of four length classes, equally likely: no longer than k + 5
       pages, one valid token on the last page, a full last page, and at
       least 2 (k + 5) pages. Pages up to the test's limit, or exactly the
       pages of a given context
   * -
     - ``c_query``, ``c_flags``
     - Negative query channels one time in five. Summaries random, the
       bounds of the keys, all equal, or leaders on pages 16i.
       ``PAGE_LIST`` and ``IRQ``
   * -
     - ``c_append``
     - Append page (page 0 one time in four) and slot (slot 0 one time in
       four), and whether an attend of the same context follows at once
   * -
     - ``c_error``, ``c_stream``
     - No error, a failing read or a failing write (14 : 4 : 2), SLVERR or
       DECERR, and the stream: for an attend the block table of either
       pass, the query, a summary, K or V, or the output or page-list write;
       for an append its block table, key or summary read, or its summary
       write. The stream is one that the job's shape issues, and ``pick``
       chooses its burst
   * - ``shr_memory_profile``
     - ``c_latency``
     - Read latency 20 to 300 cycles (300 one time in three), write latency
       1 to 80
   * -
     - ``c_backpressure``
     - Stalls on or off (three to one), and with them a stall rate of 0 to
       60% on each of AR, R, AW, W and B, and long ``awready`` stalls
   * -
     - ``c_read_order``
     - R bursts reordered across IDs, and R beats interleaved

Every item gets a context of its own. For an item with an error a scratch copy
of the model predicts the job without the error and lists its bursts of the
chosen stream. One beat of the picked burst then answers with the error, and
the model's prediction of the job, and of every job behind it on the same
context, sees it. Completion and descriptor errors halt the block and are left
to the directed tests. After each batch the test reads ``ERR_INFO``: with no
job failed ``VALID`` must be 0, otherwise ``RESP``, ``WRITE``, ``SOURCE`` and
``JOB`` must name one of the failing jobs, with the tag that the scoreboard
gives it and the class or write point of its status. The capture is then
cleared.

The Verilator build of the testbench runs these tests too, outside ``make
test-verilator``, and ``top-random`` and ``top-random-mix-1`` were run there
and passed. Verilator's solver draws other values for the same seed, so a
seed names a different run in each simulator, and many of its draws of the
job item fail and are tried again.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Jobs
   * - ``top-random``
     - Eight batches of one to three attends with up to 200 pages and
       k up to 256, no errors, a memory profile each
   * - ``top-random-mix-1``, ``top-random-mix-2``, ``top-random-mix-3``
     - At least 40 jobs each in batches of one to four items, attends and
       appends with up to 96 pages and k up to 64, errors injected, a memory
       profile each batch
   * - ``top-append-random``
     - Its attends are drawn with the pages of their context, and each batch
       draws a memory profile with stalls and interleaving on

Errors and limits
-----------------

These tests predict every status code with the reference model and also
check the intended code against the Status codes table of the
specification. Each failing job runs with other jobs in flight, and those
jobs must complete with their own records and data. After each failing
response the test reads ``ERR_INFO`` and ``ERR_ADDR``, clears the capture and
reads ``VALID`` back as 0.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Cases and checks
   * - ``top-validation``
     - 25 descriptors, each failing one rule (opcode, H, k, L, alignment of
       each address, range of the block table, query, output, page list and
       append block table, and two rules at once to show that the first
       decides), run alone: no read or write but the descriptor and the
       record, and the record within read latency plus write latency plus
       100 cycles of the doorbell. Failures among good jobs. Fields that an
       opcode does not use are not checked. Regions that end exactly at
       2^40 are in range. The capture stays empty
   * - ``top-read-errors``
     - SLVERR and DECERR on each read class 1 to 9 (block table in pass 1,
       in pass 2 after pass 1 and with every page selected, of an append,
       query, summary, K, V, append key and append summary), each between an
       attend ahead and an attend and two appends behind. No output or
       summary of the failed job, none of its reads outstanding when its
       record is answered, capture and clear
   * - ``top-write-errors``
     - SLVERR and DECERR on the output (first and last head), the summary
       (slot 0 and a later slot, with an attend of the same page behind
       it) and the page list (the only beat, and the second of two, with no
       output after either); capture with ``WRITE`` set and the AW address
   * - ``top-fatal-halt``
     - Descriptor read SLVERR and DECERR behind two long jobs, and
       completion write SLVERR and DECERR with three jobs in the table
       behind (DECERR also fails the next record). While the halt drains,
       ``ENABLE`` stays 1 and ``HALTED`` and ``FATAL`` stay 0, and a write of
       ``ENABLE`` = 1 does not restart fetching. Then ``STATUS``, ``CTRL``,
       ``IRQ_STATUS`` (``FATAL`` only, as a failed record raises neither
       ``DONE`` nor ``ERROR``), ``FATAL_INFO`` (the first failure),
       ``DESC_HEAD``, ``COMP_TAIL``, the capture, no AXI traffic while
       halted, only the jobs before ``DESC_HEAD`` run, and the resume runs
       the rest
   * - ``top-address-fault``
     - Frames one frame past 2^40 in pass 1, at a forced page read only in
       pass 2, with every page selected, and in two appends; frames that end
       exactly at 2^40 in both passes and appended. A read error ahead of
       the fault in issue order (query, summary) decides the status, one
       behind it does not. No output or summary is written and the capture
       stays empty
   * - ``top-table-end``
     - n = 7, 21, 22, 37, 53, 69, 100 and 117 with DECERR on the 256 bytes
       before each block table and from the line after its last entry to
       4 KB: every job completes with status 0
   * - ``top-desc-ring``
     - Doorbells that post nothing (no traffic, ``STATUS`` reads
       ``ASLEEP`` only), a ring of five entries filled with four, indices
       that wrap, a second doorbell while the first descriptors are being
       fetched, and a ring of two
   * - ``top-comp-ring``
     - Rings of three and two entries with ``COMP_HEAD`` moved one record at
       a time: records stop at ``COMP_HEAD`` + ``COMP_SIZE`` − 1, no record
       is written into an unread slot, jobs in flight plus unread records
       stay within ``COMP_SIZE`` − 1, and ``COMP_TAIL`` wraps
   * - ``top-in-flight``
     - Eight jobs rung at once: ``IN_FLIGHT`` reaches four and never more,
       ``BUSY`` is set with jobs in flight, and no more than two descriptors
       are fetched past the job table
   * - ``top-limits``
     - k = 1 with H = 1 and H = 4 (n = k + 6), k = 256 with H = 4 over 300
       pages, k = 256 with L = (k + 5) × 16 and (k + 5) × 16 + 1, and
       k = 255 with equal scores
   * - ``top-lengths``
     - L = 1, 16, 17, 80, (k + 5) × 16 and (k + 5) × 16 + 1 for k = 1, 3
       and 16, with infinities and NaNs past L
   * - ``top-long-context``
     - L = 131,072 with k = 2 and H = 1, and a short job behind it
   * - ``top-selection-after-failure``
     - An attend with the page list (k = 40 over 60 pages, or k = 200 and 256
       over 280 and 300 pages) fails with SLVERR and DECERR on the pass-2 read
       of block-table beat 1 or 2, which pass 1 read without error. Its pages
       below that beat have zero summaries, so the read goes out with most of
       the selection still to come. One to four short attends with the page
       list (n = 6 to 13, k = 1 to 4, H = 1 to 4, pass 1 in all but the
       full-selection ones) run behind it, and one ahead of it in one case.
       Every short job must write its own page list, read K and V of exactly
       its selected pages and write the output over them. Read latency is
       drawn per burst from 10 to 150 cycles, with R beats interleaved. The
       model's error responses depend on the address alone, so the failing
       job is predicted with a failing last V beat, and its status is then
       set to the pass-2 block-table code from the Status codes table
   * - ``top-selection-tag-reuse``
     - An attend with k = 256 over 2,000 pages (H = 1, no page list) fails in
       pass 2 at page 0, whose frame ends past 2^40 (``ADDRESS_FAULT``), whose
       first K beat answers SLVERR or DECERR, or whose pass-2 read of
       block-table beat 0 does. Three quick jobs follow, so the next attend
       takes the failed job's tag, then three more and a second attend on the
       same tag. The quick jobs of a batch are all appends, all descriptors
       that fail validation (``BAD_OPCODE``, ``BAD_HEADS``, ``BAD_TOPK`` or
       ``BAD_LENGTH``) or all attends that select every page. Of the two
       attends on the reused tag one runs pass 1 (n = 12, k = 3) and the
       other selects every page (n = 6, k = 2), in either order. Its 15
       batches give each failure each kind of quick job, at a read latency of
       300 or 40 cycles or drawn per burst from 10 to 150 with R beats
       interleaved. Every record must hold its job's own status and page
       count, every attend behind the failed one must write its own page list,
       read K and V of exactly its selected pages and write its output. After
       a failing read ``ERR_INFO.JOB`` must hold the failed job's tag, and
       after an address fault the capture stays empty. The block-table
       failure is predicted as in ``top-selection-after-failure``. A batch
       whose jobs are not all complete 40,000 cycles after its doorbell
       fails, and the block is reset before the next batch

The specification leaves some points open, and these tests take the strict
reading:

* An address fault or a validation failure is not a failing response, so
  it leaves the capture registers empty.
* For a read, ``ERR_ADDR`` may name the failing beat or its burst. For a
  write it names the burst's AW address.
* The specification does not state the depth of the job table. The tests
  take four from the two-bit ``ERR_INFO.JOB`` field.
* With a completion write failing, a job whose table entry frees on that
  record may or may not be taken before the halt. The test accepts either,
  and requires ``DESC_HEAD``, ``COMP_TAIL`` and the jobs that ran to agree.

Not covered yet
---------------

* Writes to read-only registers are not tested, because the specification
  does not say how they answer.
* Errors on two reads of one job, where the status depends on issue order,
  are not driven. Each read-error test places one failing range per job,
  and ``top-address-fault`` orders one read error against an address fault.
* The SRAM chip enables are not checked low while idle at the top level,
  because the power monitor sees the unit clocks and the ports only.

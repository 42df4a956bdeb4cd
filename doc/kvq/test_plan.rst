Shrike-KVQ test plan
====================

The quantizer is verified at its ports. The top-level testbench drives the
whole block through AXI4 and APB4 and compares every byte it writes with the
quantizer's transaction-level reference model, which was written from the
interface specification without the RTL. The model is checked in turn by an
independent NumPy implementation on fixed seeds (``make check-kvq-model``).
Bound checkers carry each unit's handshake and invariant assertions into every
run, and their failures count as test failures.

The testbench shares its memory model, memory image, APB driver, random
source and interfaces with the engine's. The memory answers reads after 300
cycles, can stall every channel at random, returns bursts of different IDs
out of order with their beats interleaved, and answers SLVERR or DECERR in
error ranges. It is reset with the block.

Every test is a make target ``kvq-NAME`` with its own fixed seed, and ``make
test`` runs them all. Each ends with the line ``NAME: N passed, M failed``.
The same testbench builds under Verilator (``make kvq-tb-verilator``, then
``make kvq-verilator-NAME``) for line and branch coverage, and ``make
kvq-test-verilator`` runs ``smoke``, ``read-errors``, ``fatal-completion``
and ``random-start`` on that build.

Stimulus
--------

Each job comes from one ``randomize()`` of a job item, whose named
constraint blocks give the format, the page count, the valid tokens of the
last page, the data profile and the injected fault. Tests turn blocks off or
add inline constraints. Source data is written procedurally, half by half,
because the simulator's solver is slow and mishandles arrays. The profiles
are:

- the memory's hashed fill, values near 1.0;
- exponents over a wide span, so that codes reach subnormals and zero;
- the largest or smallest exponents, so that the scale tops out or clamps to
  −126;
- ordinary halves with infinities, NaNs and subnormals placed among them,
  also in masked tokens;
- zeros, subnormals, infinities and NaNs everywhere;
- one half of each page all zeros, all NaNs, or subnormals only.

Every job takes fresh tables and frames, and its frame numbers are shuffled,
so each read and write belongs to exactly one job.

Checks in every test
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - What is compared
   * - Frame contents
     - Every K code, V code and trailer beat written against the model's
       lines for the job, bit for bit. A line outside every job's expected
       lines and undefined ranges is an error, and so is a line written
       more often than its jobs write it. Lines written by several pages are
       compared in page and job order. The K codes of a page whose V read failed are compared when
       they are written.
   * - Completion records
     - Each record against the model's, in job order, at ``COMP_BASE + 64 ×
       index``, after every expected line of the job is written, every
       burst of the job answered and every read of the job returned.
   * - Read order
     - Descriptor reads on ID 64 inside the ring, one beat, at most eight
       outstanding. Block-table reads on ID 65, one beat, at most eight
       outstanding, in ascending order for each table, never past the beat
       holding entry n − 1. Each source table beat is followed on the next AR
       handshake by the destination beat of the same index, and no
       destination beat comes without it. A pair past a job's first goes out
       only once every earlier job with no fault has issued all of its pairs.
       Page reads as 8-beat bursts in page order, K then V, in address order,
       each once, only after both table beats that map the page. Burst b of
       a half on an ID with ``ID mod 8 = b``, and every burst of a half on
       one half-slot. Page reads in job order.
   * - Tags and jobs in flight
     - A job's tag is its place in ring order since reset, modulo 8, and
       ``ERR_INFO.JOB`` is compared with it. A record can wait in the design's
       queue before its AW shows, so at the port a job is taken to hold its
       tag from its first read while its record's AW is not presented and a
       read or burst of it is outstanding or a line of it is unwritten. At
       most eight jobs hold a tag, and a job's first read must not come while
       the job eight ahead of it holds the same tag.
   * - Reads of failed jobs
     - No read for a job that failed validation. No page read at or past the
       failing page of a table error or address fault, and none more than
       four pages past a failing K or V read.
   * - Write order
     - A job's bursts page by page: four 8-beat K bursts, four 8-beat V
       bursts and the 5-beat trailer, each in address order.
   * - AXI rules
     - INCR bursts of 64-byte beats, 1 to 8 beats, no 512-byte crossing,
       ``axcache`` 3 and ``axprot`` 0, write ID 0 with every strobe set,
       ``wlast`` and ``rlast`` on the last beat, payloads held until ready,
       no page read ID reused while outstanding.
   * - Reset and ready levels
     - Valid, ready, ``pready``, ``pslverr`` and ``irq`` low in reset and at
       the first three rising edges of ``clk`` after ``rst_n`` rises. The
       unit clocks can tick at the first two of them, and no unit clock edge
       follows the third until a descriptor is posted with ``ENABLE`` set.
       ``rready`` and ``bready`` rise with the unit clocks' first run, within
       two edges of it, never fall again before a reset, and are high
       whenever a read or write is presented.
   * - Interrupt
     - The pin follows the enabled causes, and ``IRQ_STATUS`` holds ``DONE``
       and ``ERROR`` as the records predict.
   * - Idle
     - After every batch of jobs and at the end, ``STATUS`` reads ``ASLEEP``
       and no gated unit clock has an edge for 32 cycles (200 at the end).
   * - Unit clock timing
     - The power monitor keeps the software's view of the rings from the
       accepted register writes and the records answered. While a posted
       descriptor has no record, ``ENABLE`` is set and the block is not
       halted, the unit clocks must tick on every edge from the second edge
       after the write that opened it. Once no job is open and no read,
       W beat or B is outstanding, the edge of the last R beat or B counts
       as edge 0, the clocks must have stopped by edge 3 and stay stopped
       until a write posts a descriptor. The same idle rule holds once a
       halt has drained, and the stop that ends the drain is timed from the
       last R beat or B by the same bound, with posted descriptors left
       open. The monitor prints the measured edge of every halt. All four
       clocks tick together, and on every edge with a transfer outstanding.
       A ``STATUS`` read follows the engine's ``ASLEEP`` rule. Any miss
       fails the test. The monitor is shared with the engine's testbench.
   * - Registers after jobs
     - ``COMP_TAIL`` and ``DESC_HEAD`` after each batch. The four counters
       against the traffic seen, in the tests that call for them.
       ``PERF_PAGES`` must equal the sum of the model's ``PAGES`` over the
       records presented on AW, also after read and write errors.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - What it runs and checks
   * - ``kvq-smoke``
     - Two short jobs, one in each format, and the counters.
   * - ``kvq-standard``
     - The standard job: 2,048 pages, E4M3, nine valid tokens in the last
       page, 300-cycle memory with no backpressure. Fails when doorbell to
       completion record (its B) exceeds 290,000 cycles, when valid read
       beats fill less than 90% of the cycles from the first page beat to the
       last, when bytes read fall below the pages, block tables and
       descriptor or exceed them by more than 1%, or when frame bytes written
       differ from 2,048 × 4,416 or record bytes from 64. Prints each figure.
   * - ``kvq-formats``
     - Every data profile in both formats, four jobs a batch.
   * - ``kvq-one-token``
     - Last pages with one valid token, with infinities and NaNs in the
       masked tokens, in both formats.
   * - ``kvq-special-halves``
     - Halves of zeros only, NaNs only and subnormals only (scale 0).
   * - ``kvq-placed-specials``
     - Infinities, NaNs and subnormals placed in halves of ordinary values,
       values everywhere special, and extreme exponents.
   * - ``kvq-back-to-back``
     - 64 one-page jobs posted together, the format changing between them,
       300-cycle memory with no backpressure. Fails above 200 cycles a page
       from the doorbell to the last record's response, and prints the
       figure. ``STATUS`` is read throughout, and ``IN_FLIGHT`` must stay
       within eight and within the jobs without a record.
   * - ``kvq-same-frame``
     - Two pages of one job and a page of the next job on destination
       frames already written in the batch. Each line is compared in the
       order its writes must land.
   * - ``kvq-random-mix-1``, ``-2``, ``-3``
     - 48 random jobs, half of them one page long, in batches of one to six
       or eight to twelve, so that eight jobs are in flight, with random
       stalls on every channel, reordered and interleaved read bursts and
       long ``awready`` holds. Mix 3 adds random faults of every kind.
   * - ``kvq-validation``
     - Each validation rule between clean jobs, with its status, ``PAGES``
       = 0, its record in job order and no read for it.
   * - ``kvq-read-errors``
     - SLVERR and DECERR on a K and on a V burst at the first, a middle and
       the last page, on the second of nine jobs, so that eight are in
       flight and a ninth waits. The later jobs are checked bit for bit,
       and the capture registers after each batch.
   * - ``kvq-table-errors``
     - Block-table errors on either table at the first, a middle and the last
       beat, both responses, under random backpressure. The page count comes
       from the model.
   * - ``kvq-address-fault``
     - Source and destination frames whose last byte passes 2^40 while the
       first does not, and the largest frame number, at each position.
   * - ``kvq-write-errors``
     - SLVERR and DECERR on K, V and trailer bursts at each position, with
       the capture registers.
   * - ``kvq-write-error-long``
     - A write error on page 1 of a 2,048-page job. Fails when the job reads
       more than eight half-slots and a table beat of each table after the
       failing response.
   * - ``kvq-table-end``
     - Jobs of 1 and 2,048 pages with unmapped memory (DECERR) just past
       each table. Both must succeed.
   * - ``kvq-nonfinite-error``
     - Jobs failing at a middle page with an infinity before the failing
       page (flag set) or after it (flag clear).
   * - ``kvq-fatal-descriptor``
     - A descriptor read error while an earlier job runs. That job completes,
       then the block halts with ``FATAL_INFO``, ``DESC_HEAD``, the capture
       registers and the interrupt checked. With ``FATAL`` clear, writes of
       bit 0 set to ``IRQ_ENABLE``, ``COMP_HEAD`` (odd), ``ERR_INFO`` and
       ``IRQ_STATUS``, and a ``CTRL`` write of ``ENABLE`` = 0, must leave
       ``HALTED`` set, ``ENABLE`` and ``DESC_HEAD`` unchanged and no
       descriptor read for two read latencies after each. The block then
       runs the failing descriptor once ``ENABLE`` is written.
   * - ``kvq-fatal-completion``
     - A completion write error (DECERR, then SLVERR) with four more jobs
       posted. The jobs taken before the halt have their records, the rest
       none until the restart.
   * - ``kvq-reset``
     - Reset with reads landing, with a half draining and with a write burst
       half sent, the memory reset with the block. The first access after
       each release starts in the first cycle (an ID read, or a doorbell
       that must be ignored because the rings are off), then a job runs.
   * - ``kvq-power``
     - Idle windows between jobs with no unit clock edge, doorbells swept
       from the previous job's completion AW to past its B, and the
       conversion lanes' operand loads, which fail when they exceed valid
       words by more than 2%. Writes that post nothing (the same tail,
       ``ENABLE`` again, ``IRQ_ENABLE``, ``COMP_HEAD``, ``ERR_INFO``) must
       leave the clocks stopped. Prints the worst wake and sleep edges of
       the power monitor over the run, and fails above 2 and 3 or when
       either was not measured.
   * - ``kvq-registers``
     - Reset values, read-only registers, reserved bits, strobes, unlisted
       offsets, refused ring sizes and ring writes while enabled, ``pslverr``
       in each case, and the clear of the counters.
   * - ``kvq-random-start``
     - The smoke jobs with every flop of the block starting from a random
       value.
   * - ``kvq-write-error-late``
     - A K write error on page 1 of a six-page job answered 1,500 cycles
       late, so that later pages are written and answered OKAY behind it.
       ``PAGES`` must stay at the failing page.
   * - ``kvq-lookahead-close``
     - A job of two or three pages, then a job of one or two table beats rung
       one cycle later at each step of a sweep, with bursts returned in
       issue order. One step makes the reader start the second job's table
       read in the cycle the first job closes.
   * - ``kvq-desc-wrap``
     - Descriptor rings of three and two entries. Software first posts into
       each entry as soon as ``DESC_HEAD`` has passed it, 24 jobs a ring,
       then fills the ring in batches with the block idle between them.
       Each ring wraps twelve times or more.
   * - ``kvq-comp-full``
     - A completion ring of four slots and eleven short jobs rung at once.
       Software holds ``COMP_HEAD`` back and moves it one to three slots at
       a time. With the ring full, the records written must be exactly
       ``COMP_HEAD`` + 3, ``COMP_TAIL`` and ``DESC_HEAD`` must match,
       ``IN_FLIGHT`` must be 0, the clocks must run while descriptors wait,
       and every unread record must still be in memory.
   * - ``kvq-long-then-short``
     - Jobs of 100, 70, 49 and 33 pages, each followed by seven one-page
       jobs, then two long jobs among one-page jobs, under random stalls on
       every channel. The one-page jobs' first pairs fill the pairs in
       flight while the long job still needs its later pairs.
   * - ``kvq-desc-error-window``
     - Eight descriptors posted together, the first, the fourth or the last
       answered with SLVERR with the block idle, or with DECERR while a
       24-page job runs. Software writes ``ENABLE`` = 1 either as soon as
       the failing beat is seen, while the halt drains, or after the halt.
       No descriptor read may be issued more than eight cycles after the
       failing beat. At
       ``HALTED`` no descriptor read is outstanding, the jobs ahead of the
       failed descriptor have their records and the others none, and
       ``CTRL``, ``FATAL_INFO``, ``DESC_HEAD`` and the capture registers are
       checked. After the restart every descriptor completes once. Fails if
       no early write lands with descriptor reads outstanding.
   * - ``kvq-table-error-reuse``
     - Source and destination table errors and address faults that close a
       job of 17 to 48 pages at page 0, or at page 16 for a table error on
       beat 1, while a later pair of it is in flight, followed by nine
       one-page jobs that take its tag at once. Zero to seven jobs go ahead
       of it, so that its tag varies, with and without backpressure.
       ``ERR_INFO.JOB`` is checked for the table errors.
   * - ``kvq-write-error-halves``
     - A K write error (SLVERR and DECERR in turn) on page 1 of a
       twelve-page job, its response delayed one cycle more in every run,
       until the failing response has landed at each of the eight burst
       positions of a half in issue. The job's page reads must end at a half
       boundary and stay within eight halves and a table pair after the
       response. Fails if a position is missed in 160 runs.
   * - ``kvq-late-page-error``
     - Sixteen one-page jobs posted together, five of them failing on the
       last beat of K or V or the first beat of V, so that the error arrives
       after the job's last half is issued. Once in order with no
       backpressure, with the capture registers checked, and once under
       random stalls with reordered bursts.
   * - ``kvq-table-close-stall``
     - A one-page job, then a job of 17 to 48 pages that fails at page 0 on
       either table (SLVERR and DECERR) or on either address fault.
       ``arready`` is held low for 4, 8 or 40 cycles, from 0 to 27 cycles after
       the first job's destination table beat, so that the long job fails
       while its second pair waits for the AR channel. The capture registers
       are checked after each run. Fails if no run ends the long job with its
       second pair never read.
   * - ``kvq-tail-fetch``
     - One job rung, then more posted and rung at steps from its
       descriptor's AR to a few cycles past its data, so that ``DESC_TAIL``
       moves while the fetch is under way (seven of the eleven writes are
       answered with the read outstanding, and the test fails if none is).
       Every descriptor must be read once, in ring order.

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Finding
     - Top-level test or check
     - Cover points
   * - 1: V read error after K was written
     - ``kvq-read-errors`` (V at the first, a middle and the last page, the
       K codes of the failing page compared if written, the next jobs bit for
       bit)
     - ``ERROR_READ_VALUE`` positions
   * - 2: block-table error stopped issue at a timing-dependent page
     - ``kvq-table-errors`` under random backpressure, ``kvq-random-mix-3``
     - ``ERROR_SRC_TABLE``, ``ERROR_DST_TABLE`` positions
   * - 3: failed job freed its tag with reads outstanding, write error did
       not stop the reader
     - ``kvq-read-errors`` (eight jobs in flight and a ninth waiting); the
       scoreboard refuses a record with a read of its job outstanding;
       ``kvq-write-error-long``
     - ``four_jobs_in_flight``
   * - 4: infinities, NaNs and subnormals set the scale
     - ``kvq-placed-specials``, ``kvq-special-halves``
     - ``kvq_input``
   * - 5: E4M3 infinity rule against the NumPy check
     - ``make check-kvq-model``; infinities of both signs in E4M3 in
       ``kvq-placed-specials``
     - ``E4M3.INPUT_WITH_INFINITY``
   * - 7: table lookahead read past the table end
     - ``kvq-table-end``
     -
   * - 8: non-finite flag of a failed job
     - ``kvq-nonfinite-error``
     - ``nonfinite_failed_job``
   * - 9: descriptor read error during an earlier job
     - ``kvq-fatal-descriptor``
     - ``descriptor_read_error``
   * - 10: address fault tested the frame start only
     - ``kvq-address-fault``
     - ``address_fault_wrap``
   * - 11: pair store full of later jobs' first pairs starved the head job
     - ``kvq-long-then-short``; the pair order check
     - ``kvq_outstanding`` table bins
   * - 12: descriptor read error with other descriptor reads in flight
     - ``kvq-desc-error-window``
     - ``kvq_outstanding`` descriptor bins, ``descriptor_read_error``
   * - 13: dropped table pair outlived its job and its tag
     - ``kvq-table-error-reuse``; the scoreboard refuses a record with a
       table read of its job outstanding, and a read that belongs to no job
     - ``tag_reused_at_once``
   * - 14: budget misstated two bounds
     - ``kvq-back-to-back``
     - ``kvq_outstanding`` job bins
   * - 15: reader stop mid-half left a half incomplete
     - ``kvq-write-error-halves``
     -
   * - 16: late read error placed a second end marker
     - ``kvq-late-page-error``
     -

Finding 6 (7-bit read IDs) is met by the ports and checked by every read.

Cover points
------------

Covergroups are sampled in both simulators, and each bin also has a hit
counter that every test prints, because the simulators' own coverage figures
are not portable. ``make kvq-cover-points`` sums the counters over the suite
and fails on any bin below its goal. ``make coverage`` sums them the same way
over its Verilator runs of every test.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Point
     - Bins
     - Goal per bin
   * - ``kvq_input``
     - Format crossed with the input class of a half: ordinary, zeros only,
       NaNs only, subnormals only, with an infinity, with a NaN, with a
       subnormal, a special in a masked token only
     - 2
   * - ``kvq_tokens``
     - Valid tokens of the last page, 1 to 16, in jobs that succeed
     - 1
   * - ``kvq_error``
     - Source table, destination table, K, V, K write, V write and trailer
       write errors crossed with SLVERR and DECERR
     - 1
   * - ``kvq_error_position``
     - The same kinds crossed with the first, a middle and the last page
       (the beat, for a table)
     - 1
   * - ``kvq_slot``
     - Half-slot of each half, from its ARID
     - 4
   * - ``kvq_event``
     - Each validation rule, either address fault, a frame that wraps past
       2^40, descriptor reads and their errors, completion write errors of
       each response, read errors of each response, the non-finite flag in a
       successful and a failed job, the ``IRQ`` flag, job boundaries in the
       read stream, a wrap of the half-slot ring from slot 7 to 0,
       interleaved and reordered R beats, W ahead of AW, four jobs in flight,
       a doorbell during a completion write, a reset in mid-traffic, pages
       sharing a destination frame, a job's first read within 24 cycles of
       the record AW of the job eight ahead of it (a tag reused at once)
     - 1
   * - ``kvq_outstanding``
     - Reads outstanding on ID 64, reads outstanding on ID 65, and jobs
       holding a tag as the port shows them, each at 1 to 8, sampled as the
       count rises. Bin 8 of ID 65 is four pairs in flight
     - 1

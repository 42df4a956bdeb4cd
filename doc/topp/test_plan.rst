Shrike-TOPP test plan
=====================

The sampler is verified at its ports. The top-level testbench drives the
whole block through AXI4 and APB4 and compares every completion record with
the sampler's transaction-level reference model, which was written from the
interface specification without the RTL. The model is checked in turn by an
independent NumPy implementation on fixed seeds (``make check-topp-model``).
Bound checkers carry each unit's handshake and invariant assertions into
every run, and their failures count as test failures.

The testbench shares its memory model, memory image, APB driver, random
source and interfaces with the engine's and the quantizer's. The memory
answers reads after 300 cycles with no limit on reads outstanding, can stall
every channel at random, returns the bursts of the two read IDs in any order
with their beats interleaved, and is reset with the block.

Every test is a make target ``topp-NAME`` with its own fixed seed, and
``make test`` runs them all. Each ends with the line ``topp-NAME: N passed,
M failed``, where a job passes when no check failed between its doorbell and
its record's write response.

Rows and sweeps
---------------

Each job reads a row of its own, placed alone in a 2 MB region at a random
64-byte offset within a 512-byte block, so that every read belongs to one job
and the first burst of a sweep has 1 to 8 beats. The ignored lanes of every
last beat hold NaN, +inf or random bits.

The memory serves each job's row sweep by sweep. An AR at the row's first
beat begins a new sweep, and the beats of that sweep come from the model's
row object for that sweep: the row as written, with any logits changed for
that sweep only and any error responses placed on beats of that sweep. The
model is given the same row object, so a changed logit or a failing beat
means the same thing to the model and to the memory.

Stimulus
--------

Jobs come from one ``randomize()`` of a job item, whose named constraint
blocks give the kind (top-p or greedy), V, the logits profile, the scale
class, p, the draw class and the injected fault. Tests turn blocks off or add
inline constraints, and the standard jobs and corner cases are built by hand.
Logits are written procedurally, because the simulator's solver is slow. The
profiles are:

- uniform over a few units around a random centre;
- a low plateau with a few high peaks;
- steps of 2^-12 below the maximum, so that keys repeat;
- 50 units wide, so that many tokens have −x ≥ 32 and no key;
- spread values with 30% to 95% of the tokens masked by −inf;
- small integers, so that values tie exactly;
- one value everywhere;
- −0, +0 and subnormals of both signs at the maximum;
- zeros, subnormals, −inf and values near the FP32 limits, whose
  differences overflow;
- −inf everywhere but one token.

c is log2(e), log2(e) / T with T from 0.25 to 4, a value near the smallest
normal (every key 0) or near the largest (every token below m excluded).
Greedy jobs carry random c, p and u, in range or not.

The injected faults are a validation failure of a chosen rule, SLVERR or
DECERR on a chosen beat of a chosen sweep, a NaN or +inf in the row, a row
of −inf only, and changed logits in one later sweep (a value above m, a NaN,
+inf, or every logit −inf). The model's outcome of every faulted job is
checked against the fault's intent before the job runs, and a mismatch is a
test failure marked as test setup. Descriptor read errors and completion
write errors are placed on a chosen ring slot.

Checks in every test
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - What is compared
   * - Completion records
     - Each record beat against the model's, bit for bit (cookie, status,
       opcode, pass, skipped, descriptor index, token, argmax, m, nucleus
       and the zero words), in job order, exactly once, at ``COMP_BASE + 64
       × index``, never into a full ring, and only once every read of the
       job has returned. On a mismatch every field is printed.
   * - Sweeps
     - Logits reads on ID 0, each inside its job's row. Each sweep starts
       at beat 0 and reads on in ascending order, each beat once, in bursts
       that end at every 512-byte boundary and at the row's end. A sweep
       begins only once the previous one has issued its last beat. A greedy
       job begins one sweep, a top-p job at most four, a job that failed
       validation none. When its record is issued, a job that succeeded
       must have read whole sweeps for the passes before its last and its
       last pass up to the sampled token. A job that failed must have read
       whole sweeps for passes 1 and 2 where it failed later, begun the
       sweep of the pass it failed in and, for a read error, reached the
       failing beat.
   * - Job order and tags
     - Logits reads keep job order. A job's tag is its place in ring order
       since reset, modulo 4, and ``ERR_INFO.JOB`` is compared with it. A
       job's first read must not come while the job four ahead of it, which
       held the same tag, has a read outstanding.
   * - Descriptor reads
     - One beat on ID 1, at the next ring index, never past the last rung
       descriptor, at most four outstanding.
   * - AXI rules
     - INCR bursts of 64-byte beats, 1 to 8 beats, no 512-byte crossing,
       ``axcache`` 3 and ``axprot`` 0, at most 64 logits reads outstanding,
       ``rlast`` and ``wlast`` on the last beat, payloads held until ready.
       Writes are one-beat records on ID 0 inside the completion ring with
       every strobe set, each W beat no earlier than its AW.
   * - Reset and ready levels
     - Valid, ready, ``pready``, ``pslverr`` and ``irq`` low in reset and in
       the two cycles after ``rst_n`` rises. ``rready`` and ``bready`` stay
       low until a descriptor is posted with ``ENABLE`` set, never fall
       again before a reset, and are high whenever a read or write is
       presented, so no R beat or B waits once the block runs.
   * - Interrupt
     - The pin follows the enabled causes within 8 cycles of a cause
       clearing and 32 of one setting, and ``IRQ_STATUS`` holds ``DONE`` and
       ``ERROR`` as the answered records predict.
   * - Idle
     - After every batch and at the end, ``STATUS`` reads ``ASLEEP`` with
       ``BUSY``, ``HALTED`` and ``IN_FLIGHT`` clear, ``COMP_TAIL`` and
       ``DESC_HEAD`` match, and no read is outstanding.
   * - Counters
     - In the tests that call for them, ``PERF_READ_BEATS``,
       ``PERF_WRITE_BEATS`` and ``PERF_JOBS`` against the traffic seen, and
       ``PERF_PASSES`` against the sum of the model's ``PASS`` over the
       records presented on AW.

The AXI checker of the engine's testbench is bound to the engine's AXI unit
and its reorder-buffer slots, so it does not apply here. The port rules
above are checked by the testbench's monitor instead. The testbench sees no
unit clock, so the wake and sleep timing and the idle rule of the
specification's Power section are checked by the power monitor below.

Power monitor
-------------

The power monitor (``shr_topp_power_monitor``) is bound to the top in every
top-level test, so each run also checks the specification's Power section.
It counts the rising edges of the five unit clocks and follows the ports as
the quantizer's monitor does: reads, W bursts and B responses outstanding,
the descriptors posted through ``DESC_TAIL`` and the records answered. It
also watches the memory enables and the lanes' operand loads inside the
block. Every miss is an assertion failure of the test, and the first 20 are
printed with their edge. Edges of the free clock are counted from the edge
of the event (the register write, or the last R beat or B) as edge 0.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rule
     - Check
   * - Reset
     - All unit clocks tick on every edge in reset, including the two cycles
       after ``rst_n`` rises, from the second edge of the reset on (the gate
       may not be open on the first). None ticks on the first edge after it.
   * - Wake
     - While a posted descriptor has no answered record, ``ENABLE`` is set
       and the block is not halted, all five tick on every edge from edge 2
       after the write that posted it or set ``ENABLE``.
   * - Work in flight
     - All five tick on every edge with a read, W beat or B outstanding or an
       AXI valid presented. They also tick while a descriptor read is
       outstanding, or a descriptor answered OKAY has no answered record,
       with ``ENABLE`` set or clear. A halt suspends this last rule until it
       has drained.
   * - Sleep
     - With no job open and nothing outstanding, no unit clock ticks from
       edge 3 after the last R beat or B until a write posts a descriptor.
       The same holds while ``ENABLE`` is clear with descriptors posted and
       none fetched, and once a halt has drained. The stop that ends a
       halt's drain must come by edge 3 too.
   * - Together
     - The five clocks tick on the same edges.
   * - ``STATUS.ASLEEP``
     - A read of 1 allows no unit clock edge until the next write of
       ``DESC_TAIL`` or ``CTRL``. A read of 0 needs a unit clock edge on the
       edge before the read, on its edge or on the next.
   * - Idle enables
     - On every edge without a unit clock edge, and on every idle edge of
       the sleep rule, the chip enables of the four ``fakeram7_256x256``
       macros of the landing FIFO, the read and write enables of the 16
       ``fakeregfile_128x64`` histogram files and every lane operand load
       are low.
   * - Histogram files
     - A lane's read enable is high only on the edge after a pass-2 or
       pass-3 beat with that lane keyed, or the first beat of a level,
       reached the histogram, or while the bin scan runs. Its write enable is
       high only three edges after such a keyed beat. Pass-1 and pass-4 beats
       never reach the histogram, so while they are the only work every file
       stays disabled.
   * - Landing FIFO
     - A macro write comes only on the edge after a logits R beat. A macro
       read is followed two edges later by a beat on ``buffer_lanes_beat``,
       unless a cut or skip comes in between.
   * - Operand loads
     - At most 2% more loads than uses, over the test (below).
   * - Taps
     - A test fails when an operand bank, the FIFO macros or the histogram
       files show no enable at all while their beats went by, because the
       monitor would then no longer see the design.

Operand loads
~~~~~~~~~~~~~

Each bank of operand registers is held against the beats that use it. The
compare tree's leaves (``in_valid`` of ``shr_topp_lanes_max``) are held
against delivered pass-1 beats. The 16 subtractors (``shr_fp32_add``) and
the 16 multipliers (``shr_fp32_mul``) are held, each as one bank, against
delivered beats of passes 2 to 4. An edge counts once for a bank when any of
its lanes loads, and beats are counted from ``buffer_lanes_beat`` on every
edge out of reset. We count the banks apart because the multiplier loads
three edges after the subtractor, so a single count of edges with any load
would charge every gap in the beat stream twice. The test fails when the
loads exceed the uses by more than 2%, the specification's target.

At the end of every test the monitor prints the figures, with the loads line
in this form::

  power: standard: lane operand loads on 114688 edges against 114688 edges with a beat that uses them, 0.000% over (target at most 2%)

It then prints the loads of each bank, the edges with a FIFO macro or a
histogram file enabled, the worst wake and sleep edges with their counts,
the stop edge of each halt, and the edges run, the idle edges checked and the
misses.

.. list-table::
   :header-rows: 1
   :widths: 26 15 15 12 10 10 12

   * - Target
     - Loads
     - Uses
     - Over
     - Wake
     - Sleep
     - Halt stop
   * - ``topp-standard``
     - 114,688
     - 114,688
     - 0.000%
     - 2
     - 2
     -
   * - ``topp-batch``
     - 917,504
     - 917,504
     - 0.000%
     - 2
     - 2
     -
   * - ``topp-greedy``
     - 16,384
     - 16,384
     - 0.000%
     - 2
     - 2
     -
   * - ``topp-random-mix-1``
     - 55,422
     - 55,422
     - 0.000%
     - 2
     - 2
     -
   * - ``topp-fatal-windows``
     - 8,647
     - 8,647
     - 0.000%
     - 2
     - 2
     - 3
   * - ``topp-reset``
     - 3,821
     - 3,823
     - −0.052%
     - 2
     - 2
     -
   * - ``topp-reset-passes``
     - 45,180
     - 45,198
     - −0.040%
     - 2
     - 2
     -

Wake, sleep and halt stop are the worst edges over the test, against bounds
of 2, 3 and 3. In the two reset tests the resets cut multiplier loads whose
subtractor had already loaded. The other 35 tests of the suite also show
0.000%, and every wake and sleep of the suite came on edge 2. Of the 15
halts in the suite, one in ``topp-fatal-windows`` stopped on edge 3 and the
rest on edge 2.

Not exercised
~~~~~~~~~~~~~

- No test clears ``ENABLE`` while descriptors are held or posts descriptors
  with ``ENABLE`` clear. The monitor checks both cases, but the suite never
  reaches them.
- The bin scan reads up to seven bins of every histogram file past the bin
  that reaches the target, since the stop is decided at the end of the scan's
  pipeline. The monitor counts these reads as part of the scan.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - What it runs and checks
   * - ``topp-smoke``
     - Three short jobs, top-p and greedy, and the counters.
   * - ``topp-standard``
     - The standard sample job: V = 262,144, c = log2(e), p = 58,982,
       u = 2^32 − 1, logits uniform over 12 units with the largest in the
       last beat (so the threshold bin holds thousands of tokens and pass 4
       reads the whole row), 300-cycle memory with no backpressure. Fails
       when the doorbell to the record's write response exceeds 70,000
       cycles, when valid read beats fill less than 95% of the cycles from
       the first logits beat to the last, when bytes read fall below four
       sweeps and the descriptor or exceed them by more than 1%, or when
       bytes written differ from 64. Prints each figure.
   * - ``topp-batch``
     - 64 top-p rows of 32,768 posted together, T from 0.8 to 1.25 and p from
       0.6 to 0.98 changing between them, u = 2^32 − 1, each row built like
       the standard row. Fails above 9,000 cycles a job from the doorbell to
       the last record's response, when bytes read are more than 1% off four
       sweeps of every row and the descriptors, or when ``STATUS.IN_FLIGHT``,
       read throughout, never reaches 4 or exceeds the jobs open.
   * - ``topp-greedy``
     - A greedy job of V = 262,144. Fails above 17,500 cycles from the
       doorbell to the record's response, or when bytes read are more than
       1% off one sweep and the descriptor.
   * - ``topp-lengths``
     - V of 1, 2, 15, 16, 17, 31, 32 and 33 in both kinds, sixteen one-beat
       rows back to back (most of them skip pass 3), a row whose last byte
       is at 2^40, and V = 262,144 in both kinds.
   * - ``topp-all-equal``
     - Rows of one value, V of 1, 16, 1,000 and 5,000, both kinds.
   * - ``topp-zero-ties``
     - Ties at the maximum of −0 and +0 in both orders, of a negative
       subnormal and +0, of a positive subnormal and −0, a positive
       subnormal as the largest logit (m = +0), and random rows of the
       zero-tie profile.
   * - ``topp-masks``
     - Rows with most tokens masked by −inf, both kinds.
   * - ``topp-one-finite``
     - One finite logit among −inf, V of 1, 16, 17, 700 and 4,096, both
       kinds (a nucleus of one token and a skip).
   * - ``topp-scale-limits``
     - c near the smallest normal and near the largest on three profiles,
       and rows with logits near the FP32 limits at c = log2(e).
   * - ``topp-p-limits``
     - p = 1 and p = 65,536 on five profiles.
   * - ``topp-draw-limits``
     - u = 0 and u = 2^32 − 1 on five profiles.
   * - ``topp-skips``
     - A row of 262,144 whose threshold bin holds one token, the token in
       the last beat: fails when bytes read are more than 1% off three
       sweeps and the descriptor, and prints the beats of sweeps 3 and 4. A
       row of 100,000 with the token in mid-row: fails if sweep 4 issues any
       beat, and prints the bytes read against two sweeps and the sampling
       sweep up to the token. Short rows with skips back to back, where the
       pass-4 sweep has begun and is cut.
   * - ``topp-interleaved``
     - Greedy and top-p jobs alternating, V, c and p changing, two batches
       of twelve.
   * - ``topp-random-mix-1``, ``-2``, ``-3``
     - About 100 random jobs in batches of one to four or six to ten, with
       random stalls on every channel and descriptor and logits beats
       interleaved. ``STATUS.IN_FLIGHT`` is read throughout. Mix 3 adds
       faults of every kind, among them read errors that are never judged.
   * - ``topp-validation``
     - Every validation rule twice between clean jobs, two rules broken at
       once (the earlier decides), and the edge values that pass (c at the
       smallest and largest normal, p of 1 and 65,536). Each failing job has
       ``PASS`` = 0, zero results, its record in job order and no read, and
       the capture registers stay clear.
   * - ``topp-greedy-fields``
     - Greedy jobs with c of ±0, a subnormal, a negative value, ±inf and NaN,
       and with p of 0, 65,537 and 131,071, which must succeed, each beside
       a top-p job with the same field, which must fail validation.
   * - ``topp-read-errors``
     - SLVERR and DECERR on a random judged beat in each pass (pass 4 on a
       beat up to the sampled token), each failing job between clean jobs,
       with the capture registers (``VALID``, ``RESP``, ``JOB``, ``SOURCE`` =
       1 and the failing burst's address) after each batch. Then errors that
       are never judged: past the sampled token, and in the sweep discarded
       after a skip, whose jobs must succeed.
   * - ``topp-nonfinite``
     - +inf and NaN of both signs at the first, a middle and the last valid
       lane, both kinds, each batch closed by a clean job.
   * - ``topp-no-finite``
     - Rows of −inf only, V of 1, 16, 17 and 1,000, both kinds, each
       followed by a clean job, and five random rows of −inf only.
   * - ``topp-changed``
     - For pass 2, 3 and 4, a logit above m, a NaN, +inf and a sweep of −inf
       only (Z = 0 in pass 2, a fine scan short of the target in pass 3, no
       token in pass 4), each job followed by a clean one. Fails when the
       model's record does not end in the pass meant.
   * - ``topp-fatal-descriptor``
     - A descriptor read error (SLVERR, then DECERR) while an earlier job
       runs. That job completes, then the block halts with ``CTRL``,
       ``FATAL_INFO``, ``DESC_HEAD``, the capture registers and the
       interrupt checked. After the restart the failing descriptor and the
       next run once each.
   * - ``topp-fatal-completion``
     - A completion write error (DECERR, then SLVERR) with six more jobs
       posted. The jobs taken before the halt have their records and the
       rest none until the restart, with ``FATAL_INFO``, ``DESC_HEAD`` and
       the capture registers checked.
   * - ``topp-read-error-beats``
     - SLVERR and DECERR on the first and the last judged beat of each pass
       (for pass 4 a row whose token is in its last beat), on the first and
       last beat of greedy rows, on beats of passes 2 to 4 that wait behind
       m or a scan (the log prints how many cycles after the previous
       sweep's last beat each one arrived), on rows of 2 to 64 logits whose
       sweeps are all issued before pass 1 ends, past the sampled token and
       in the sweep discarded after a skip. Each failing job is followed at
       once by a clean top-p job and a clean greedy job. After each batch
       the capture registers must hold the first failing response that the
       ports carried, or nothing.
   * - ``topp-nonfinite-next``
     - +inf and NaNs of both signs at the first, a middle and the last valid
       lane, and rows of −inf only (V of 1, 16, 17 and 900), both kinds, each
       followed in the same batch by a clean top-p job and a clean greedy
       job. Then a NaN and a read error in one pass 1, in both orders and on
       one beat, and a −inf row whose last beat fails: the first rule that
       holds in stream order decides.
   * - ``topp-changed-cases``
     - Through per-sweep overrides: a value above m in pass 2, 3 and 4 at
       the first and the last judged lane, NaN and +inf in each later pass,
       a value above m after the token in the token's beat, Z = 0, the
       tokens of bin b1 lowered in sweep 3 just far enough to leave the bin
       (the fine scan misses its target), and every nucleus token lowered in
       the sampling sweep, also after a skip (no token in pass 4). Each must
       end ``CHANGED`` in its pass and be followed by clean jobs. Changes
       past the token's beat and in the sweep discarded after a skip must
       leave the record clean.
   * - ``topp-fault-mix-1``, ``-2``, ``-3``
     - 70 jobs each in batches of one to eight, with every case of the
       three tests above and validation failures drawn at random, a quarter
       clean, greedy where the case allows, random stalls on every channel
       and the two read IDs reordered and interleaved. The model predicts
       every record, and the capture registers are checked after each batch
       as above.
   * - ``topp-fatal-windows``
     - A descriptor read error on the first and on the last of the
       outstanding descriptor reads, with no job running and with four
       running, and on the fourth of eight posted with no later read yet
       issued. The log prints the reads ahead of and behind the failing one,
       and the test fails if it was not the first or the last as meant. Jobs
       ahead of it complete, none behind it reads, the halt is checked as in
       ``topp-fatal-descriptor``, and after the restart every job completes
       once. Then a completion write error on the only job in flight.
   * - ``topp-halt-races``
     - ``ENABLE`` written once the failing descriptor beat has arrived and
       while a long job still runs: ``CTRL.ENABLE`` must read 1 and
       ``STATUS.HALTED`` 0, no descriptor read may follow, and the halt
       clears the bit. A completion write error during the drain of a
       descriptor read error, and two completion write errors in one halt:
       ``FATAL_INFO`` and the capture registers keep the first failure, the
       failed record raises neither ``DONE`` nor ``ERROR``, and the jobs
       before ``DESC_HEAD`` are exactly those with records.
   * - ``topp-clear-races``
     - A write-one-to-clear of ``DONE`` and of ``ERROR`` whose access
       completes at every cycle from 4 before to 10 after the record's B,
       and a write of ``ERR_INFO`` at every cycle from 4 before to 10 after
       a failing R beat, with the capture registers clear or holding an
       older failure. A write that completes at or before the response's
       edge must leave the new cause or failure set, a write never leaves an
       older failure in place, the outcome changes once from set to clear as
       the write moves later, and a cause cleared at any offset must have
       shown on ``irq`` first. The log prints the last offset that left it
       set.
   * - ``topp-doorbell-races``
     - A ring of eight descriptors, one job posted a round for 64 rounds,
       with ``DESC_TAIL`` written a few cycles after a descriptor read is
       accepted, while one is presented and held by ``arready``, around the
       return of the last one, and back to back. Every descriptor must be
       read once in ring order and never past the tail, and run once. Fails
       unless at least 16 tail writes land while a descriptor read is
       presented or outstanding.
   * - ``topp-record-overlap``
     - Rows of 9,600 to 24,000 logits placed over the completion slots of
       the four jobs ahead, so that their records land in the row while its
       later sweeps are issued, top-p and greedy, with records that end the
       job at once or only change its keys. The memory keeps the values each
       sweep was served, and the model's record is taken from them, so the
       job's record is still compared bit for bit. Fails unless at least six
       of the eight rows were served changed values.
   * - ``topp-reset``
     - Reset in pass 1 of a long job, in its pass 2 and with a record write
       outstanding, the memory reset with the block. The first access after
       each release starts in the first cycle (an ID read, or a doorbell
       that must be ignored because the rings are off), then top-p jobs run
       on the histogram state the reset left.
   * - ``topp-reset-passes``
     - Reset of a 16,384-logit top-p job, with a job queued behind, in the
       middle of each pass, two cycles after the first beat of passes 2, 3
       and 4 (held for m, the coarse scan and the fine scan), 60 cycles into
       the coarse and the fine scan, in the middle of a greedy job's pass
       and just after the next job's first beats arrive. The points are
       found from the R beats and the sweep count at the ports.
   * - ``topp-reset-writes``
     - Reset with a record's B held back, with its W held after its AW, with
       its AW presented and not accepted, with four descriptor reads and
       nothing else outstanding, at 700 cycles of latency once 504 or more
       logits beats are in flight (the landing space fully reserved), at 16
       cycles of latency 120 cycles into the fine scan while sweep 4 lands,
       and during a halt drain with ``ERROR``, ``DONE`` and a capture held.
       Then an APB write started while ``rst_n`` is low, which must be held
       and take effect once the block is out of reset.

       In both reset tests and ``topp-reset`` the first access after each
       release starts in the first cycle out of reset and is one of an ID
       read, a ring base written and read back, ``STATUS``, ``IRQ_STATUS``
       with the capture and fatal registers, and a doorbell that must be
       ignored. Then a top-p job of 2,000 to 6,000 logits runs first on the
       histogram state the reset left, with a greedy and a short top-p job,
       all against the model. The monitor checks the valid and ready
       outputs on every edge of each reset and the two cycles after it.
   * - ``topp-registers``
     - Reset values, read-only registers, reserved bits, strobes, unlisted
       offsets, refused ring sizes and ring writes while enabled, ``pslverr``
       in each case, writes that post nothing (``STATUS`` stays ``ASLEEP``
       and nothing is read), and the clear of the counters.
   * - ``topp-rings``
     - A descriptor ring of three entries and a completion ring of four, two
       jobs a batch for twelve batches, then eleven jobs against the
       four-slot ring with ``COMP_HEAD`` moved one to three slots at a time.
       While jobs wait the ring must hold exactly three unread records, with
       ``BUSY`` set and ``IN_FLIGHT`` 0.
   * - ``topp-random-start``
     - The smoke jobs with every flop of the block starting from a random
       value.

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Finding
     - Top-level test or check
     - Cover points
   * - 17: histogram bins zeroed only by the scan
     - ``topp-random-start``, ``topp-reset`` (top-p jobs first after each
       reset), ``topp-read-errors`` (a clean job after a cut in mid pass 2
       and mid pass 3), ``topp-lengths`` and ``topp-skips`` (one-beat rows
       with skips back to back)
     - ``read_error_2``, ``read_error_3``, ``skip``
   * - 18: greedy descriptors against validation
     - ``topp-greedy-fields``; every greedy job carries random c, p and u
     - ``greedy_fields_out_of_range``
   * - 19: a skipped pass 3 wasted a sweep
     - ``topp-skips`` (bytes read on the long row, no sweep 4 on the
       mid-row case), the sweep checks
     - ``skip_sweep_cut``
   * - 20: c = 0 left x undefined
     - ``topp-validation`` (c of ±0, subnormal, infinite, NaN),
       ``topp-scale-limits`` (logits near the FP32 limits)
     - ``bad_scale``
   * - 21: a cut job waited for a hold
     - ``topp-no-finite`` and ``topp-changed``, each failing job followed
       by a clean one
     - ``no_finite``, ``changed_2`` to ``changed_4``
   * - 22: m at ties of zeros
     - ``topp-zero-ties``
     - ``PROFILE_ZERO_TIES``
   * - 23: outstanding reads not budgeted
     - ``topp-standard`` read-beat figure, the 64-read limit in every test
     -

Cover points
------------

Covergroups are sampled in both simulators, and each bin also has a hit
counter that every test prints, because the simulators' own coverage figures
are not portable. The testbench takes a job's points from the model's record
when the record is answered OKAY. Events that only the units see are counted
by a monitor bound to the top level (``shr_topp_cover_monitor``), each on its
unit's own clock, and printed at the end of the run as ``bound cover`` lines,
which a netlist run does not have. ``make topp-cover-points`` sums both kinds
over the simulator's run of the suite and ``make coverage`` over its Verilator
runs. Either fails on any bin below its goal, which is 1 for every bin, on a
log with no counts, and on two logs that disagree on the bins.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Point
     - Bins
   * - ``topp_status``
     - Each status code of the specification
   * - ``topp_failure_pass``
     - Read errors in pass 1 to 4, changed logits in pass 2 to 4
   * - ``topp_profile``
     - Each logits profile in a job that succeeds
   * - ``topp_length``
     - V of 1, 2 to 15, 16, a partial last beat, whole beats, above 4,096,
       and 262,144, in jobs that succeed
   * - ``topp_event``
     - Descriptor reads and their errors, completion write errors of each
       response, logits read errors of each response, the ``IRQ`` flag, a
       skip, a skip after the pass-4 sweep began, a sampling sweep cut
       before the row's end, job boundaries in the read stream, interleaved
       R beats of the two IDs, four jobs in flight, a reset in mid-traffic,
       a greedy job with c or p out of range, a row ending at 2^40
   * - ``topp_kind``
     - Top-p and greedy jobs that succeed
   * - ``topp_pass`` (bound)
     - Passes 1 to 4, each counted when its first beat leaves the buffer.
       After a skip the fine sweep leaves as pass 4
   * - ``topp_cut`` (bound)
     - Every cut where it can occur: a read error in pass 1 to 4, a NaN or
       +inf and a row with no finite logit in pass 1, a changed beat in pass
       2 to 4, Z = 0 at the end of pass 2, a fine scan short of the target,
       pass 4 ending with no token, and the sampled token
   * - ``topp_hold`` (bound)
     - A beat held at the buffer's output for m, for b1, and for k* and r
       (a pass-4 sweep, and a fine sweep delivered as pass 4 after a skip),
       and a beat of a cut pass dropped while its hold was still closed
   * - ``topp_stream`` (bound)
     - The reader waiting with fewer than 8 beats of the landing FIFO free
   * - ``topp_hist`` (bound)
     - A same-bin update forwarded from the update just ahead of it and from
       the one before that, the coarse scan stopping at bin 0, the fine scan
       stopping at bin 0 and at bin 127, and two or more tokens on k*
   * - ``topp_halt`` (bound)
     - The end of the drain after a descriptor read error and after a
       completion write error

The coarse scan cannot stop at its last bin in a top-level run. Keys from
15,873 up weigh 0, so the running sum reaches the target by bin 124. The
histogram unit testbench fails unless its scans stop at each of the 128
coarse and 128 fine bins (``make test-topp-hist``), and its Verilator run is
part of ``make coverage``.

The table gives the bins that met their goal over the suite of 42 tests, and
the fewest hits of any bin of the point in each simulator's run.

.. list-table::
   :header-rows: 1
   :widths: 22 10 17 17 17 17

   * - Point
     - Bins
     - Met, ``make topp-cover-points``
     - Met, ``make coverage``
     - Fewest hits, simulator
     - Fewest hits, Verilator
   * - ``topp_event``
     - 16
     - 16
     - 16
     - 1
     - 1
   * - ``topp_status``
     - 12
     - 12
     - 12
     - 5
     - 4
   * - ``topp_failure_pass``
     - 7
     - 7
     - 7
     - 19
     - 17
   * - ``topp_profile``
     - 10
     - 10
     - 10
     - 22
     - 23
   * - ``topp_length``
     - 7
     - 7
     - 7
     - 5
     - 5
   * - ``topp_kind``
     - 2
     - 2
     - 2
     - 307
     - 315
   * - ``topp_pass``
     - 4
     - 4
     - 4
     - 706
     - 591
   * - ``topp_hold``
     - 5
     - 5
     - 5
     - 273
     - 396
   * - ``topp_cut``
     - 13
     - 13
     - 13
     - 11
     - 9
   * - ``topp_hist``
     - 6
     - 6
     - 5
     - 4
     - 0
   * - ``topp_stream``
     - 1
     - 1
     - 1
     - 113,285
     - 114,076
   * - ``topp_halt``
     - 2
     - 2
     - 2
     - 5
     - 5

``make coverage`` fails on ``topp_hist.fine_last_bin``. The simulator's
runs reach it four times, all in random jobs, and the Verilator runs, whose
random jobs differ, never. No directed test yet puts k* on the last key of
its bin. ``row_at_address_limit`` is met by one job, the row ending at 2^40
in ``topp-lengths``.

Line and branch coverage
------------------------

The testbench also runs under Verilator with line and branch coverage.
``make coverage`` builds it beside the engine's and the quantizer's
testbenches, runs every top-level test and the buffer and histogram unit
testbenches on it, and merges the sampler's data apart from the other
blocks', so that their rows keep their own figures. ``make coverage-topp``
does the same for the sampler alone. Each unit is a row of the files named
by its prefix, with its submodules, and the whole-sampler row adds the common
cells as the sampler uses them. The SRAM and register-file models stand in
for the PDK's macros and are in no row. Every row must reach 90% of its lines
and of its branches.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Row, ``make coverage-topp``
     - Lines
     - Branches
   * - ``topp-frontend``
     - 100.0% (244 of 244)
     - 100.0% (76 of 76)
   * - ``topp-reader``
     - 98.0% (147 of 150)
     - 100.0% (66 of 66)
   * - ``topp-buffer``
     - 100.0% (199 of 199)
     - 100.0% (504 of 504)
   * - ``topp-lanes``
     - 100.0% (180 of 180)
     - 98.8% (85 of 86)
   * - ``topp-hist``
     - 100.0% (272 of 272)
     - 100.0% (722 of 722)
   * - ``topp-select``
     - 100.0% (200 of 200)
     - 100.0% (103 of 103)
   * - ``topp-all``
     - 99.8% (1,738 of 1,742)
     - 99.9% (1,858 of 1,859)

The sampler has no exclusion of its own. Two exclusions of the common cells
apply to it as to the other blocks: the halt state never takes encoding 3,
and the register block's empty default arm cannot run. Their reasons are in
``dv/coverage/exclusions.txt``.

Each run lists the lines and branches left in ``uncovered.txt`` beside its
data. Five are left:

- The FP32 adder's result below the normal range (the ``exp_low`` arm of
  ``shr_fp32_add``). In the sampler it needs d = l − m to be subnormal,
  which takes a maximum m that is a small normal and a logit a few units in
  the last place below it. No profile draws such a pair.
- The three arms of the reader's ``next_pass`` and the zero arm of the
  lanes' ``logit_order``. They run, since the reader steps a top-p job
  from each sweep to the next through them and every zero or subnormal
  logit takes the zero arm (``topp-zero-ties``), but Verilator folds a case
  or an if whose arms only return a value into one conditional expression
  and keeps no counter for the arms. The functions' own lines are counted.

Not covered
-----------

These rules of the specification have no test, or a test that reaches
them only in part:

- The counters' wrap at 2^32.
- A write of ``ERR_INFO`` in the very cycle a failure is captured. The
  capture is taken some cycles after the failing R beat, and no port shows
  that cycle. A design in which the write won in that cycle would look at
  the ports like one that captures a cycle later, so ``topp-clear-races``
  checks the writes at and before the beat and the single change of
  outcome, not the capture's own cycle. The interrupt causes do not have
  this gap, because a cause cleared at any offset must first show on
  ``irq``.
- The cycle from which a new ``DESC_TAIL`` is used. The specification
  gives no latency from the tail to the descriptor read, so
  ``topp-doorbell-races`` checks order, reads past the tail and
  exactly-once, not the cycle.
- A landing FIFO holding 512 beats. Beats land at most one a cycle, and the
  longest hold is about 140 cycles, so the buffer cannot fill from the
  ports. ``topp-reset-writes`` resets with the landing space fully reserved
  by reads in flight and with beats landing behind the fine scan instead.

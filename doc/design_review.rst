Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it (operations meeting on one state, full
queues, errors and resets in mid-operation) and recomputed its budgets. A
second reading of the plan against the requirements added the cases marked
R2. Each finding below was fixed in the plan or the specification before the
RTL was written, and each names the test or run that covers it.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Append(P, slot 0) then append(P, slot 1): slot 0 issues no summary
       read, so the second append read the old summary before the first
       write landed
     - Serious
     - Every append makes its hazard entry when its key read is issued and
       clears it on the summary write's B response
     - ``test-walker`` (hazard cases), ``top-append-hazard``,
       ``top-append-random``, ``make model``
   * - 2
     - An append whose key or summary read fails never writes, so its hazard
       entry stayed for ever and later summary reads of the page stalled
     - Serious
     - The entry also clears on the append's end marker when the job ends in
       error
     - ``test-walker`` (append read error), ``top-append-read-error``,
       ``make model``
   * - 3
     - Pass-2 block-table lookahead with a one-line store either deadlocked
       or allowed one read in flight, giving about 60% valid beats
     - Serious
     - A frame queue of at least six entries holds the frames of pages whose
       V is not yet issued plus the lookahead, and is the credit for
       block-table reads
     - ``test-walker`` (every page on a new line), ``top-new-line``,
       ``top-standard`` (pass-2 rate), ``make model``
   * - 4
     - L = 16(n − 1) + 1: rows past L may hold Inf or NaN, and a V row
       multiplied by p = 0 gave NaN in every accumulator
     - Serious
     - K and V beats of tokens past L load no operands and add nothing
     - ``test-mul_array`` (masked tokens), ``top-one-token``
   * - 5
     - A reset with reads and a write outstanding: after release, slot 0's ID
       was reused and a stale burst taken as a descriptor
     - Serious
     - The block's reset is the reset of its AXI and APB interfaces, and the
       memory system is reset with it, as the interface specification
       states
     - ``top-reset``
   * - 6
     - A doorbell during the previous job's completion write: the descriptor
       read was issued, then the AXI engine was gated when the B returned
     - Serious
     - Units sleep only when no job is in flight, no descriptor is posted,
       fetched or held, and nothing is outstanding on AXI
     - ``test-frontend`` (doorbell sweep), ``top-power`` (doorbell sweep
       and the power monitor bound into every top-level test)
   * - 7
     - 1-beat slots all started in the even bank, so the drain could not
       alternate banks
     - Minor
     - A slot's first beat goes to the bank after the previous slot's last
       beat
     - ``test-axi`` (1-beat throughput)
   * - 8
     - Two 8-beat block-table bursts ahead needed 8,192 bits of flops
     - Minor
     - Bursts of up to four beats, one ahead, in 4,096 bits
     - ``test-walker`` (pass-1 read sequence)
   * - 9
     - With H = 1 the running sum l got a term every cycle against a
       two-stage adder
     - Minor
     - The softmax unit issues one token every four cycles whatever H is
     - ``test-softmax``
   * - 10
     - Pass-1 block-table bursts ran past the end of the table into an
       unmapped neighbour that answers DECERR
     - Minor
     - The last burst is trimmed to the beats holding needed entries
     - ``test-walker`` (read sequence), ``top-table-end``
   * - 11
     - A page-list write error arrived during pass 2 but did not stop the
       output write
     - Minor
     - The error closes the job like a read error
     - ``test-walker`` (page-list error), ``top-write-errors``
   * - 12
     - The credit rule overstated what consumers can take: the array has no
       input buffer and stalls the head of the stream
     - Minor
     - Slots are reserved at issue, and a consumer stalls the head only on
       work that depends on earlier slots or the write path; the stalls are
       listed
     - ``make model`` (read stream)
   * - 13
     - Appends could not pipeline under the job-order rule, because each
       append's data reads wait for its block-table beat
     - Minor
     - The next append's block-table read is issued once the previous
       append's data reads are out; the rate is one append per block-table
       round trip
     - ``test-walker`` and ``top-append-spacing`` (about 334 cycles
       between appends at 300-cycle latency)
   * - R2-1
     - L = 16 with the page list and a page-list B delayed by 1,000 cycles:
       the output was written before the B returned SLVERR
     - Serious
     - The walker issues the end marker only after every page-list B has
       returned, and the marker carries the page-list error, so the output
       unit never writes after one
     - ``test-walker`` (late page-list B), ``top-review-late-list``
   * - R2-2
     - A failed slot-0 append is retried alone after slot 1 succeeded, and
       the retry erases key 1 from the summary
     - Serious
     - The interface specification requires software to reissue every
       append of the page from the failed slot upwards, in slot order
     - ``top-review-retry``
   * - R2-3
     - The fate of jobs in flight was undefined when the block halts on a
       fatal error
     - Serious
     - Halt stops fetch and dispatch only. Jobs in the job table finish and
       write their records, prefetched descriptors are dropped and
       ``DESC_HEAD`` names the first one not taken; the fatal interrupt is
       raised once no job is left
     - ``test-frontend`` (fatal paths and resume), ``top-fatal-halt``,
       ``top-review-fatal-drain``

Checked and held
----------------

Byte and beat counts (0.28% extra read), the cycle total (about 102,700 of
115,000 cycles), 512 beats in flight against about 330 needed, the heap rate,
the bitmap drain and scan, the accumulator loops and the accuracy claim held.
The softmax window is 128 cycles for pages after the first.

Quantizer
---------

The quantizer's plan was reviewed in the same way by a reviewer who had no
part in it, with the requirements, the engine's plan and the quantizer's plan
in hand. The budgets held: eight half-slots give 512 cycles a turn against a
slot life of about 440, and the standard quantize job comes to about 264,100
cycles. The plan and the specification were fixed as below before the RTL was
written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - K(p) is complete and drained, its four bursts out by about t + 432,
       while V(p) answers SLVERR at about t + 430. Frame p held K but no V
       or trailer, the record counted p as written, and a writer waiting for
       all nine B responses of p hung
     - Serious
     - K still goes out before V is known clean, because holding it would
       need about 7.8 of the 8 half-slots. The trailer is written only for a
       page with both halves clean, the failed page is not counted, its
       frame is undefined, and the writer closes the part-written page
     - ``kvq-read-errors`` (V errors at the first, a middle and the last
       page, the next jobs bit for bit), ``test-kvq-quant`` (failed halves)
   * - Q2
     - n = 64 and source block-table beat 2 (pages 32 to 47) answers SLVERR
       while issue is at page 18 or 19, so the count was 17 to 25 depending
       on backpressure
     - Serious
     - The reader marks the beat and issues up to the first page that it
       maps, which then fails like a page read error, so the count does not
       depend on timing
     - ``kvq-table-errors`` (both tables, several beats, random
       backpressure, count from the model), ``kvq-random-mix-3``
   * - Q3
     - Job A's K(0) answers SLVERR, its record goes out while seven halves
       still land, tag 0 passes to job E and A's late halves are drained as
       E's. A write error on page 0 of a 65,535-page job let the reader go on
       reading 512 MB
     - Serious
     - Every job ends with an end marker in the half-slot ring. Its record
       waits for its last B response and for the quantizer to pass the
       marker, and only then frees the tag. A write error stops the reader
       as a read error does
     - ``kvq-read-errors`` (four jobs in flight and a fifth waiting, later
       jobs bit for bit), ``kvq-write-error-long`` (bytes read after the
       error bounded), the formal proof of job order
   * - Q4
     - One +Inf (0x7F80) in a half of values near 1.0 gave an integer
       maximum of 0x7F80, s = 120, and every code underflowed to zero
     - Serious
     - A lane whose exponent field is 0 or 255, or whose token is masked,
       enters the maximum as 0
     - ``kvq-placed-specials``, ``kvq-special-halves`` (a half of
       subnormals only has s = 0), ``test-kvq-quant``
   * - Q5
     - float8_e4m3fn turns an infinity into NaN where the plan saturates to
       ±448, and it keeps the BF16 subnormals that the plan flushes
     - Serious
     - The NumPy check applies the specification's flush and saturation
       before the cast, and the specification fixes the NaN sign as the
       input's
     - ``make check-kvq-model`` (seeds with infinities, NaNs of both signs
       and subnormals in both formats)
   * - Q6
     - Read IDs 0 to 65 do not fit in 6 bits
     - Minor
     - ARID is 7 bits, stated in the specification
     - The top's ports, and the testbench's check of every read ID
   * - Q7
     - n = 1 or n = 2,048 against an unmapped neighbour: a one-beat table
       lookahead read past the table end and gave DECERR to a valid job
     - Minor
     - The lookahead stops at the beat holding the last entry
     - ``kvq-table-end``
   * - Q8
     - The non-finite flag of a failed job depended on how far the job got
     - Minor
     - The flag counts written pages only
     - ``kvq-nonfinite-error``
   * - Q9
     - A descriptor read error while an earlier job still runs
     - Minor
     - Jobs already dispatched finish and write their records before the
       halt
     - ``kvq-fatal-descriptor``
   * - Q10
     - The address-fault check tested the frame start only, so a frame just
       below 2^40 wrapped its V half
     - Minor
     - The last byte (source +8,191, destination +4,415) is checked, with
       the frame product at full width
     - ``kvq-address-fault``

Quantizer short jobs
--------------------

One-page jobs back to back first ran at 603 cycles a page, because the
descriptor reads, the block-table reads and the table lookahead each waited a
memory latency per request and only four jobs were in flight. The change to
eight jobs, overlapped descriptor reads and a block-table queue was reviewed in
the same way, by a reviewer who had no part in it, with the requirements and
the whole quantizer plan in hand. It found the faults below, and the plan and
the specification were fixed before the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q11
     - A job of 100 pages (seven table beats) followed by one-page jobs, with
       four pair entries: the long job's beat 0 and the first pairs of the
       next three jobs fill the store, the long job's beat 1 queues behind
       the fifth job's request, and the long job stops before page 16, so the
       block hangs
     - Serious
     - The pair store has one entry more than the pairs in flight, one entry
       is always kept for the head job's next beat, and that request goes
       ahead of other jobs' first pairs
     - ``kvq-long-then-short`` (jobs of 33 to 100 pages among one-page
       jobs under random backpressure, at the pair limit), ``kvq-random-mix-1``
       to ``-3``, the reader checker's assertion of the kept entry
   * - Q12
     - Descriptors D0 to D7 are read back to back and D0 answers SLVERR. D1
       to D7 answer OKAY after fatal status, so they either ran after the
       halt or were skipped with the fetch index at D8, and an early
       re-enable matched stale beats on ID 64 to new reads
     - Serious
     - Descriptors ahead of the failed one are taken and run, the beats of
       later ones are discarded, the fetch index goes back to the failed one,
       and fatal status waits for the dispatched jobs and every read on ID 64
     - ``kvq-desc-error-window`` (the first, a middle and the last of eight
       reads, with and without a job running, re-enabled during the drain and
       after it, every descriptor completed once), ``make formal``
       (quantizer job order)
   * - Q13
     - A job of 17 pages closes on an address fault at page 0 while its beat
       1 pair is in flight. Its tag is freed, a later job on the same tag
       takes the beat as its own and reads and writes the first job's frame
       16, reporting success. A close between the two reads of a pair left
       one beat unmatched on ID 65
     - Serious
     - Pairs in flight count with the job's reads, so its record and tag
       wait for them. The drop is recorded in the queue entry at the close,
       and a pair is issued whole or not at all
     - ``kvq-table-error-reuse`` (address faults and table errors with pairs
       in flight and the tags taken again at once, frames and records against
       the model), ``make formal`` (block-table queue, bounded at 13 cycles)
   * - Q14
     - The budget misstated two bounds. V(p) lives about 486 cycles, so the
       half-slots give about 122 cycles a page rather than 112. An end marker
       in a half-slot makes a one-page job hold three slots and binds at
       about 165, and a tag held to the record's write response stretches a
       job to about 1,430 cycles
     - Serious
     - The end marker travels beside the ring and takes no slot, and the tag
       is freed when the record is issued, with its interrupt flag carried in
       the writer
     - ``kvq-back-to-back`` (64 one-page jobs, fails above 200 cycles a
       page)
   * - Q15
     - A write error for page p arrives while a later half of the same job is
       between its bursts 3 and 4, and a stop at once left that half
       incomplete
     - Minor
     - A stop takes effect at the next half boundary
     - ``kvq-write-error-halves`` (write errors timed into each of the eight
       burst positions of a later half), ``make formal`` (reader ring: every
       allocated half issues all its bursts)
   * - Q16
     - A one-page job's page read error arrives after its end marker is
       placed, and the close placed a second marker
     - Minor
     - Closing a job whose marker is placed records the error only
     - ``kvq-late-page-error`` (page errors on the last page of one-page jobs
       back to back), ``make formal`` (reader ring: one marker per job)

Top-p sampler
-------------

The sampler's plan was reviewed in the same way by a reviewer who had no part
in it, for ordinary operation, for limits, errors and mode changes, and for
budgets. The budgets held: about 66,500 cycles for the standard sample job,
8,480 a job for the standard batch and 17,090 for the greedy job, the widths
of bin sums (46 bits), counts (15), Z (50) and u × S (82), and the one-cycle
loops at 400 MHz. The plan was fixed as below before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T17
     - Histogram bins were zeroed only by the scan. The first job after reset
       added onto the register files' contents, a job cut by a read error in
       mid pass 2 left its sums for the next job, a fine level met coarse sums
       above its bin, and a one-beat job that skipped pass 3 let the next
       job's pass 2 start while a clearing scan ran
     - Serious
     - A valid bit per bin in flops, reset to zero and cleared with the lane
       totals in one cycle when a level's first beat enters. An invalid bin
       reads as zero and is written, not added to. The scan stops at the
       target, and the next level's updates start after it
     - ``test-topp-hist`` and ``test-topp-hist-random-start`` (level
       restarts after a cut, garbage in the register files),
       ``topp-random-start``, ``topp-smoke`` (a top-p job first after reset),
       ``topp-reset-passes``, ``topp-read-errors``, ``topp-changed`` and
       ``topp-changed-cases`` (good jobs after cuts in passes 2 and 3),
       ``topp-lengths`` and ``topp-skips`` (one-beat rows back to back),
       ``make formal`` (one histogram lane: every update added once)
   * - T18
     - A greedy descriptor with p = 0 failed validation under the error rule
       and returned the argmax under the definition
     - Serious
     - ``SCALE`` and ``TOP_P`` are checked for top-p jobs only
     - ``topp-greedy-fields`` (greedy jobs with zero and out-of-range c, p
       and u)
   * - T19
     - A skipped pass 3 wasted about 440 beats and a memory latency
     - Minor
     - The pass-3 reads already issued become pass 4, since they cover the
       row in the same order, and a pass-4 sweep already begun is cut
     - ``topp-skips`` (skips on long and short rows, bytes read checked),
       ``test-topp-buffer`` (skips before and after the pass-4 sweep reached
       the output)
   * - T20
     - c = 0 left x = −inf × 0 undefined
     - Minor
     - ``SCALE`` must be a positive normal FP32 value, and x = −inf excludes
       the token
     - ``topp-validation`` (c of ±0, subnormal, negative, infinite and NaN),
       ``topp-scale-limits``, ``check-topp-model``
   * - T21
     - A row with no finite logit never forms m, and its pass-2 beats waited
       at the buffer's output for ever
     - Minor
     - Beats of a cut job are dropped without waiting for their hold
     - ``topp-no-finite``, ``topp-nonfinite-next``, ``topp-changed`` and
       ``topp-changed-cases`` (each followed by good jobs),
       ``test-topp-buffer`` (drops of held passes), ``make formal`` (buffer:
       no beat of a cut job delivered, bounded at 14 cycles)
   * - T22
     - m's bits were undefined at ties of −0, +0 and subnormals
     - Minor
     - m is the logit at the argmax after the flush
     - ``topp-zero-ties``, ``check-topp-model``
   * - T23
     - With 32 reads of 8 beats outstanding the stream ran at about 83% and
       missed the sample and greedy targets
     - Minor
     - Up to 64 logits reads outstanding on one ID, and the memory model
       accepts at least 64
     - ``topp-standard`` (valid read beats from the first logits beat to the
       last), ``topp-greedy``

Implementation
--------------

Findings on the built blocks, fixed in the constraints, the RTL or the tests.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - A unit laid out alone timed its APB, AXI and interrupt ports with the
       inter-unit budget (250 ps in, from a register's clock pin), so a chip
       port that met layout could miss the top's 1,000 ps budget
     - Serious
     - The constraints give a unit's chip ports the top's budgets from the
       clock port, and the layout check fails a chip port with any other
     - ``make pnr``, ``make pnr-kvq``, ``make pnr-topp`` (chip ports column
       of the layout report)
   * - I2
     - Under that budget the APB write decode ran from ``paddr`` and
       ``psel`` into the ring pointers with 82 to 127 ps of slack in the
       three front ends' synthesis, less than layout takes from such paths
     - Serious
     - The write target and ``pwdata`` are registered in the setup phase,
       and the write strobe comes from a flop
     - ``make synth-unit-frontend``, ``synth-kvq-unit-frontend``,
       ``synth-topp-unit-frontend``, the layouts above, ``top-registers``,
       ``kvq-registers``, ``topp-registers``, the reset tests
   * - I3
     - ``top-fatal`` sat on the known-issue list for one check, so its
       idle-halt checks (halt state, capture, ``DESC_HEAD``, resume) gated
       nothing
     - Minor
     - ``top-fatal`` gates ``make test`` and allows the listed 7-edge clock
       stop for that halt alone. ``top-fatal-sleep`` keeps the 3-edge bound
       on the known-issue list
     - ``top-fatal``, ``top-fatal-sleep``
   * - I4
     - An attend failing on a pass-2 block-table read with most of its
       selection unused, and a short attend behind it: a dropped item of the
       failed job with ``last`` moved the short job's page producer past its
       own selection, which ended with status 0 and an output over the wrong
       pages
     - Critical
     - Only the items that the producer takes move its stage
     - ``top-selection-after-failure``, the walker checker's producer
       assertions
   * - I5
     - An attend failing early in pass 2 with a long selection, three quick
       jobs and then an attend on its tag: the failed job's record freed the
       tag while the selector still sent its items, which the new job took
       as its own
     - Critical
     - The walker counts open selection streams and takes items only for
       the oldest, and the selector answers every end marker with no job
       open with one abort item, so each attend job has exactly one item
       with ``last``
     - ``top-selection-tag-reuse``, ``test-walker``, ``test-topk``, the
       walker and selector checkers' stream assertions
   * - I6
     - A marker or a failed job's first score waiting behind a long scan
       read ``full_select`` and k of the tag's next job: a stray or missing
       abort item, and with a k field of 0 a scan that never ends
     - Critical
     - The marker rules read nothing from the job table, and k is held to 1
       to 256 when a job opens
     - ``top-selection-tag-reuse``, ``test-topk`` (k fields of 0 and 300)

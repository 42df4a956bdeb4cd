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

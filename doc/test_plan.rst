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
     - Bound checker of the multiply array and clock-gate assertions; the
       testbench gives ``jobs_pending`` for per-job windows
     -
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
     - ``top-short-context``, ``top-random``
     - ``attend_full_select``
   * - A last page holding one valid token
     - ``top-one-token``
     - ``last_page_one_token``
   * - All scores equal
     - ``top-equal-scores``
     - ``tie_at_selection_edge``
   * - An append followed at once by an attend on the same page
     - ``top-append``
     - ``append_slot_0``, ``append_slot_nonzero``,
       ``append_then_read_same_frame``
   * - SLVERR mid-pass ends the job with an error status and no output
     - ``top-errors``
     - ``read_error_pass1``, ``read_error_pass2``, ``read_slverr``,
       ``read_decerr``
   * - Negative query channels
     - ``top-negative-query``
     - ``negative_query``
   * - Backpressure on every channel
     - ``top-random``
     - ``ar_stalled``, ``aw_stalled``, ``w_stalled``, ``rready_low``
   * - Reset in mid-traffic and an access in the first cycle after it ends
     - ``top-reset``; reset values checked by the AXI monitor in every test
     - ``reset_mid_traffic``
   * - Random initial state
     - ``top-random-start``
     -
   * - Descriptor validation and status codes
     - ``top-errors``
     - ``validation_error``, ``address_fault``, ``write_error_output``,
       ``write_error_page_list``
   * - Fatal halts on a descriptor read error and a completion write error,
       and the resume
     - ``top-fatal``
     -
   * - Register access rules, counters
     - ``top-registers``
     -
   * - Completion ring full: dispatch waits and nothing is overwritten
     - ``top-ring-full``
     -
   * - Completion records in job order, interrupt causes
     - Scoreboard and interrupt monitor in every test; ``IRQ_STATUS`` read
       at the end
     - ``irq_flag``, ``jobs_overlapping``
   * - AXI rules (INCR, 64-byte beats, 1 to 8 beats, no 512-byte crossing,
       write ID 0, full strobes, W after its AW, ``bready`` high)
     - AXI monitor in every test
     -

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Finding
     - Top-level test or check
     - Cover points
   * - 1: slot-0 append made no hazard entry
     - ``top-append``; the monitor flags any read that overlaps a write
       awaiting its B
     - ``append_then_read_same_frame``
   * - 2: failed append left its hazard entry
     - ``top-errors`` (failed append, then an append and an attend on its
       page)
     - ``read_error_append``
   * - 3: pass-2 lookahead with a one-line store
     - ``top-new-line``; ``top-standard`` pass-2 rate
     - ``selected_pages_on_new_lines``
   * - 4: masked V multiplied by zero probability
     - ``top-one-token``
     - ``last_page_one_token``
   * - 5: reset with reads and a write outstanding
     - ``top-reset``
     - ``reset_mid_traffic``
   * - 6: units gated with a read in flight
     - ``top-back-to-back`` (doorbell during a completion write)
     - ``doorbell_during_completion``
   * - 10: pass-1 block-table burst past the table
     - ``top-errors`` (DECERR past the last needed beat)
     -
   * - 11 and R2-1: page-list write error did not stop the output
     - ``top-errors``; scoreboard checks every page-list B before the output
     - ``write_error_page_list``
   * - R2-2: failed slot-0 append retried alone
     - ``top-append`` (retry from slot 0 up)
     -

Findings 7, 8, 9, 12 and 13 and R2-3 are covered by unit tests, the
read-stream model and the front-end tests, as the design review lists.

Cover points
------------

The scoreboard and monitors count these in every top-level test and print
them on the line before the result. Points drawn from the model's view of a
job are counted when the job is rung.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Point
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
     - A job ends with a read error of that phase
   * - ``read_slverr``, ``read_decerr``
     - A job ends with a read error of that response
   * - ``write_error_output``, ``write_error_page_list``
     - A job ends with that write error
   * - ``r_beats_interleaved``, ``r_bursts_reordered``
     - An R beat arrives while another burst is part-way, or a burst
       completes ahead of an older one
   * - ``rready_low``, ``ar_stalled``, ``aw_stalled``, ``w_stalled``
     - A valid waits for ready on that channel
   * - ``jobs_overlapping``
     - A job reads before the previous job's completion
   * - ``doorbell_during_completion``
     - A doorbell is written while a completion write awaits its B
   * - ``reset_mid_traffic``
     - Reset is asserted with reads outstanding

Not covered yet
---------------

* A fatal halt with jobs still in the job table, and with prefetched
  descriptors that must be discarded, is not driven at the top level.
* Writes to read-only registers are not tested, because the specification
  does not say how they answer.
* Errors on two reads of one job, where the status depends on issue order,
  are not driven. Each error test places one failing range per job.

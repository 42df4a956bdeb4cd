Multiply array
==============

The multiply array (``shr_mul_array``) takes the query, summary, K and V beats
of the ordered read stream and turns them into pass-1 page scores, one logit
per token and head, and 128 PV products per V beat. It holds the query
registers, 128 lanes of ``shr_lane_mul``, one adder tree per head and the beat
and token reductions. Every result leaves the unit from the head flop of an
output queue, and the stream's ready leaves from a flop of a two-entry input
buffer.

Lane mapping
------------

Lane k of head h (k = 0 to 31) always multiplies beat element k, the BF16
value at bits 16k to 16k + 15 of the beat. Only the coefficient changes with
the beat's class.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Class
     - Stream operand
     - Coefficient of lane (h, k)
   * - ``SUMMARY`` beat j
     - min of channel 16j + k for k < 16, max of channel 16j + k − 16 above
     - ``q[h][16j + k mod 16]``
   * - ``KEY`` group g
     - channel 32g + k of the token
     - ``q[h][32g + k]``
   * - ``VALUE`` group g
     - channel 32g + k of the token
     - ``prob[token][h]`` of the page on offer (FP32)

A query beat (``tag.page`` = head, ``beat`` = group) loads one 512-bit group
of the query registers, ``q[4][128]`` BF16 in 16 flop groups with their own
enables. A query coefficient enters a lane as ``{bf16, 16'h0}``.

The lanes' operand flops load only when a beat is taken at the head of the
input buffer and is not being dropped. Lanes of heads at or above H
(``fe_all_job_params[job].heads``) never load, and K and V beats of tokens at
or past ``tag.tokens`` load no lane at all. A summary or unmasked K or V beat
loads the lanes of every active head in the same cycle, so the operand
registers are enabled on exactly the cycles that take such a beat.

Adder trees
-----------

Each head has a tree of 31 ``shr_fp32_add`` cells in five levels, pairs
(0, 1), (2, 3) and so on at every level. A K beat enters at level 1 with its
32 products and leaves as the beat partial P(g) of the head.

The tree and reduction adders are built with ``ROUND_STAGE`` set, so each
takes four cycles. Their sums feed the next adder's operand flops directly,
and the adder's last stage with that wire did not fit in the cycle. The output
unit takes the same build.

In pass 1 each head first forms ``v[i] = fp32_max(p[i], p[i + 16])``, the
larger of the min and max products of channel 16j + i, in a register one
cycle after the lanes. Lane products are never subnormal and their only NaN
is the canonical one, so this maximum skips the flush of ``fp32_max`` and
finds a NaN from the exponent and the top fraction bit. The checker asserts
both properties of every lane product. The 16 values enter the tree at level 2, which gives
the balanced tree of 16 that the interface specification (Arithmetic, Pass 1)
defines. A level-2 input takes the level-1 sum when that is valid and the
bound register otherwise. A summary
beat and a K beat never reach level 2 in the same cycle, because a job's
summaries all precede its K beats and an end marker waits for the tree to
drain before the next job's beats follow. The checker asserts it.

Reductions
----------

One reduction serves both passes (``shr_mul_reduce``), with three adders per
head. A partial arrives with its index (summary beat j, or K group g):

- Level a holds an even-indexed partial and adds it to the next odd one.
- Level b pairs the level-a sums in the same way.
- Level c pairs the two level-b sums of a summary page.

This gives ``(P0 + P1) + (P2 + P3)`` for a token and
``((S0 + S1) + (S2 + S3)) + ((S4 + S5) + (S6 + S7))`` for a page, the orders
of the interface specification (Arithmetic, Pass 1 and Logits). At one beat a
cycle level a gets a new operation at most every second cycle, level b every
fourth and level c every eighth, so no adder has to take two operations in
one cycle. Each level uses its hold
register before the next value of the same level can arrive, and the index
that rides with every partial steers it without any counter. A token or page
cut short by an error beat leaves only stale hold registers, which the next
even-indexed partial overwrites.

The level-c sums are held in a register for one cycle, because the adders
give them unregistered. The score is then the maximum of the head bounds by
the rules of ``fp32_max``, NaN if any bound is NaN. Adder sums, like lane
products, are never subnormal and their only NaN is the canonical one, so the
score skips the flush too, and the checker asserts it for every valid head. All pairs of bounds are
compared at once and the bound that no other exceeds is selected, because two
levels of ``fp32_max`` in a row did not fit in the cycle. The score is
registered once more before it enters its queue. Head 0 always takes
part and heads at or above H do not. That gives the same result as the two
levels with head 0's bound in place of each head at or above H, because the
maximum is associative, commutative and idempotent.

Sideband
--------

A small record (job, page, token, masked, last flags, class and index) runs
beside the datapath in delay lines that match the lane, level-1 and tree
latencies. It marks the result even when no head loaded anything, so a masked
token still gives its ``logit_t`` with ``masked`` set and zero logits.

- ``logit_t.last_token`` is set on token 15.
- ``logit_t.last_page`` is set when the page number equals
  ``fe_all_job_params[job].pages`` − 1. Pages n − 4 to n − 1 are always
  selected, so the last page of every pass 2 is page n − 1.
- ``score_t.last`` is ``tag.last`` of the page's summary beats.
- ``product_t.rescale`` is set on the beats of token 0, which carry the page's
  ``shift``. Other beats carry a zero shift. A masked token's beats give
  ``skip`` with zero products.

Logits of heads at or above H, and of masked tokens, are zero. So are the
products of heads at or above H.

Flow control
------------

The lanes and adders cannot stall, so a result is given space in its output
queue before the beat that completes it enters a lane. Each queue keeps a
count of the results reserved and not yet taken. A beat that completes a
result (summary beat 7, K group 3, every V beat) waits at the head until its
count is below the queue's depth, or a result leaves in that same cycle.

A reservation lasts from the beat to the cycle its result is taken. A queue
therefore keeps up with a consumer that is always ready when its depth is at
least the result's latency divided by the beats between results, rounded up.
``shr_mul_pkg`` derives the depths from the lane and adder stages.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Queue
     - Depth
     - Reason
   * - Score
     - 5
     - One result per 8 beats over a latency of 36 cycles
   * - Logit
     - 9
     - One result per 4 beats over a latency of 33 cycles
   * - Product
     - 5
     - One result per beat over a latency of 5 cycles

The product queue holds 5 × 4,143 bits in flops. Like the accumulators it is
read 4 Kbit wide every cycle, which no one-port macro can do.

A V beat is taken only while ``softmax_mul_prob_valid`` offers a page with the
beat's job and page. The page's last V beat (burst 7, beat 7) raises
``mul_softmax_prob_ready`` for one cycle from a flop, so the next page can be
offered two cycles later at the earliest. In the stream order
K(0), K(1), V(0), K(2), V(1) and so on a V page is followed by a K page, and
only the job's last V page can wait on this.

End markers and errors
----------------------

An end marker waits at the head until every delay line and the reduction are
empty and each queue has a free place. It then enters all three queues in the
same cycle, as a ``score_t``, ``logit_t`` and ``product_t`` with
``end_marker`` and the marker's status, behind every earlier result of its
job. The selector always receives it, also for a job without pass 1.

A beat with ``error`` set is dropped, and so is every later beat until the
job's end marker. The array also takes and discards any probability page that
is offered for a job after one of its beats carried ``error`` or after its end
marker carried a nonzero status. The softmax unit may hold such a page for a
page whose V beats never arrive, and would otherwise stall every later job.
This state clears when the next job with the same tag delivers its first beat.

Latencies
---------

Cycles from the cycle a beat is taken at the head of the input buffer to the
cycle its result is valid at the output, with no backpressure. A beat accepted
at the port reaches the head one cycle later when the buffer is empty.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Result
     - Cycles
   * - PV product of a V beat
     - 5
   * - Logit, from the token's fourth K beat
     - 33
   * - Score, from the page's eighth summary beat
     - 36
   * - End marker, once the pipelines are empty
     - 1

Timing
------

``make synth-unit-mul_array`` synthesizes the unit alone with the port
budgets of a unit between other units' flops. Its path report's worst slack
went from −273.6 ps, in a lane multiplier's rounding stage, to +147.3 ps, in
the pass-1 bound select. These changes each moved the worst path on:

* the lane multiplier's rounding in a stage of its own, and its multiply split
  in two parts (lane latency four cycles);
* the tree and reduction adders built with ``ROUND_STAGE`` (four cycles);
* the score maximum compared in parallel and registered before its queue;
* the bound and score maxima taken without a flush.

The same report gives 89,931 registers and 65,459 um² against 68,803 and
55,315 um² before. Most of the growth is the lane multiplier's third stage
and wider first stage, the product queue's fifth entry and the tree adders'
round stage.

Reduced build
-------------

The parameter ``BUILT_HEADS`` (1 to ``HEADS``, default ``HEADS``) sets how
many heads of lanes are built. Heads from ``BUILT_HEADS`` up get no query
registers, lanes, bound registers, adder tree or reduction adders. Their lane
valids and products are tied to zero, so their logits and PV products are zero
and their score bounds never take part. The decode and the lane load enables
are unchanged, which keeps the checker's load assertions true. The ports keep
their full types.

A reduced build is for layout only. It gives wrong results for any job with
more heads than it builds, so the shipped design and every simulation use the
default. The layout of the multiply array builds two heads (Synthesis
constraints and results, Layout).

Verification
------------

``make test-mul_array`` generates the stimulus and the expected results with
a Python model of the arithmetic in the interface specification (exact
rationals, rounded once per operation), runs the testbench in the simulator from the unknown
state and again from a random two-state start, and compares every score,
logit and product bit for bit. The run covers seven jobs: a four-head job with
24 summary pages and four pass-2 pages whose last page holds 5 tokens and
infinities and NaNs in its unwritten rows, a one-head job with one valid token
on its last page, an error beat in pass 1, an error beat in the middle of a
V page with a probability page left on offer, an end marker with
``ADDRESS_FAULT`` and no error beat whose leftover probability page is offered
while the next job's V beats wait, and a job reset in mid-traffic and replayed
from the first cycle after reset. The first job runs without backpressure and
measures the rates. The rest sees random gaps on the stream, random delays
before each probability page, and random ready on all three outputs.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measure (``make test-mul_array``, seed 1)
     - Result
   * - Pass-1 accepted beats
     - 192 in 192 cycles
   * - Pass-2 K and V accepted beats
     - 512 in 514 cycles, of which 2 wait for the probabilities of the
       last page
   * - Operand-register enable cycles against valid beats
     - 1,567 against 2,022 (0.775)
   * - Results compared
     - 1,163 of 1,163 match

The bound checker ``shr_mul_array_checker`` asserts stable handshakes on
every channel, low valid and ready outputs in reset, lane loads only with a
taken summary, K or V beat, no load for an inactive head or a masked token,
V loads only with their page's probabilities, reservation counts within the
queue depths and no summary and K beat meeting at level 2.

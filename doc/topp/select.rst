Selector
========

The selector (``shr_topp_select``) forms the target T from Z and the draw
remainder r from S on one pipelined multiplier, judges the beats of pass 4,
finds the sampled token and cuts the job at it, and turns every end marker
into the job's result for the front end. The arithmetic is the one given in
the interface specification (Sampling), bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Holds
   * - ``shr_topp_select``
     - Per-tag job parameters and outcomes, multiplier requests, nucleus
       weights, remainder loop, end-marker delay, results, idle flag
   * - ``shr_topp_select_mul``
     - Multiply-add a × b + addend, 50 × 32 bits, four stages
   * - ``shr_topp_select_prefix``
     - Inclusive prefix sums of the 16 lane weights, two stages

Per-tag state
-------------

We keep one set of registers for each of the four tags, so nothing depends
on how far apart the jobs run:

* p, u and the greedy flag, loaded from ``fe_units_job`` at dispatch (the
  greedy flag is control state and resets to zero);
* k*, the nucleus count and the skip flag, loaded from
  ``hist_select_nucleus``;
* r, written by the multiplier;
* the pass-4 outcome (ended flag, status, token), cleared at dispatch.

Multiplier
----------

T = ceil(p × Z / 2^16) is formed as (p × Z + 2^16 − 1) >> 16, and
r = floor(u × S / 2^32) as (u × S) >> 32. Both fit one multiply-add with a
50-bit a (Z or S), a 32-bit b (p zero-extended, or u) and a 16-bit addend.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s0
     - Operand registers
   * - s1
     - Four partial products, a in halves of 25 bits times b in halves of
       16 bits
   * - s2
     - One sum per half of a, the addend in the low one (58 and 57 bits)
   * - s3
     - Product, an add over bits 25 to 81 only

A total and a nucleus each wait one cycle in a request register of their own
and then enter the multiplier, the total first if both wait. The histogram
never asks for both at once, but neither request is lost if it did.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Cycles after the input pulse
   * - ``select_hist_target_valid``
     - 6 after ``hist_select_total_valid``
   * - ``select_buffer_sample_ready_valid``
     - 6 after ``hist_select_nucleus_valid`` (7 if a total waits)
   * - ``select_stream_cut_valid``
     - 3 after the pass-4 beat that ends the judgement
   * - ``select_fe_result_valid``
     - 4 after ``hist_select_end_valid``

r is written on the edge that raises sample-ready, so it is in place before
the buffer can release the job's first pass-4 beat.

Pass-4 judgement
----------------

Only beats of ``PASS_SAMPLE`` are taken from ``lanes_select_beat``. A lane's
nucleus weight is its weight when it is keyed and its key is at most k* of
the beat's tag, and zero otherwise. The lanes never key a masked lane, so no
mask is needed here.

The prefix module sums each group of four lanes in its first stage and adds
the totals of the groups below in its second, giving 16 inclusive prefixes
of 36 bits. The beat's r rides along with it, read from the tag's register
as the beat enters.

The loop stage keeps the remainder, r less the nucleus weight of the job's
earlier beats. A beat of a tag other than the open one, or the first beat
after the open job's marker, starts from r. Lane i hits when its prefix
exceeds the remainder (bits 49 to 36 of the remainder zero and bits 35 to 0
below the prefix). Prefixes never fall, so lane 15 hits whenever any lane
does and the token is the lowest lane that hits, at 16 × beat + lane. The
remainder then loses the beat total. Only these compares and the 50-bit
subtract are in the loop.

A beat ends the judgement by the first rule that holds:

#. error set: ``read_status(resp)``;
#. changed set: ``STATUS_CHANGED``, even where the token lies in the beat;
#. a lane hits: status 0 and the token;
#. last set: ``STATUS_CHANGED``, since the row held no token.

The ending beat records the outcome under its tag and raises
``select_stream_cut_valid`` once. Every later beat of the job is ignored.

End markers and results
-----------------------

Markers wait three cycles in a delay line, one more than the prefix stages,
so every pass-4 beat that reached the selector before its marker, or in the
same cycle, has been judged when the marker is read. The result is written
one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 22 15 12 51

   * - Case
     - Status
     - Passes
     - Other fields
   * - Marker status nonzero
     - marker's
     - pass + 1 if ``ran``, else 0
     - ``skipped`` from the marker, the rest zero
   * - Greedy, status 0
     - 0
     - 1
     - token and ``argmax`` from the marker's argmax, ``max`` from the
       marker, count 0
   * - Top-p, token found
     - 0
     - 4
     - token from the judgement, ``argmax`` and ``max`` from the marker,
       count and ``skipped`` from the nucleus
   * - Top-p, judgement failed
     - judgement's
     - 4
     - ``skipped`` from the nucleus, the rest zero
   * - Top-p, no ended judgement
     - ``CHANGED``
     - 4
     - ``skipped`` from the marker, the rest zero

The last row covers a marker that finds no pass-4 beats of its job, or beats
that stopped before the last one. It cannot occur with the other units as
specified, but it ends the job instead of waiting.

The open job closes only on its own marker. Two top-p jobs in a row can share
a tag when the three jobs between them end before pass 4, and the second
must start from its own r.

Idle
----

``select_fe_idle`` is registered. It is low for a cycle after any input pulse
and while a request waits, the multiplier, the prefix stages or the marker
delay hold anything, a job is open in the loop, or an output pulse is high.

Assertions
----------

The checker (``shr_topp_select_checker``) is bound to the unit and asserts:

* one result per end marker, four cycles later with the marker's tag, and
  results in tag order;
* zero token, argmax, m and count on a nonzero status;
* at most one token and one cut per job, and each cut from an ending beat;
* the target and the draw never use the multiplier at once, and a waiting
  nucleus is never overwritten;
* T equals ceil(p × Z / 2^16) by a wide multiply of its own;
* sample-ready only for a job whose nucleus came, with r equal to
  floor(u × S / 2^32) in the tag's register;
* pass-4 beats only, and only after their job's sample-ready;
* an idle flag only while nothing is held.
